Frequency acquisition and acquisition control
=============================================

Each path finds its carrier frequency with an FFT search on the M-th power of
the matched-filter output (``bgl_freq_search``) and is sequenced by
``bgl_acq_ctrl``, which owns the derotator FCW, the loop gears and holds, and
every restart. The search takes one sample per cycle and knows nothing of the
symbol rate. Frequencies are in FCW units, cycles per sample times 2^32.

Search signal flow
------------------

``bgl_freq_power`` -> ``bgl_fft256`` -> bin power -> accumulator
(``bgl_ram_1r1w``) -> peak and mean -> ``bgl_freq_interp`` -> FCW offset.
Everything after the FFT is one module, ``bgl_freq_accumulator``, so that it
can be laid out apart from the FFT. The search control, ``bgl_search_ctrl``
inside ``bgl_freq_search``, marks the frames and tells it which bins to keep.
It is a module of its own so that it can be laid out too.

The control was moved out of ``bgl_freq_search`` on ``89e6d89``. The move was
checked once by hand, and neither check is a make target:

- eqy proved ``bgl_search_ctrl`` equal to the inline control of the commit
  before, copied unchanged into a module with the same ports, with the
  registers matched by name.
- ``dsec`` of ``yosys-abc`` proved the old and new ``bgl_freq_search``
  sequentially equal with the power stage, the FFT and the accumulator cut
  out (``expose -evert``). Their outputs become inputs shared by both sides,
  and their inputs are compared every cycle. The three parts did not change.
  The same check with the parts inside (17,100 flops a side) did not finish
  in 20 minutes.

Both checks fail on a copy whose guard is 15 samples, and ``dsec`` also fails
on a copy with the first-frame and last-frame inputs of the accumulator
swapped.

The search has the ports below besides the samples and its configuration. A
start pulse samples ``acq_search_warm_i``, ``acq_search_m_log2_i`` and
``acq_search_alternate_i``. A start in mid-search abandons the running search,
which then gives no result.

==========================  =====  =================================================
port                        width  meaning
==========================  =====  =================================================
``acq_search_start_i``      1      start pulse
``acq_search_warm_i``       1      warm search (window around the prediction)
``acq_search_m_log2_i``     2      M of the search, 1, 2 or 3 for M = 2, 4, 8 (0 acts
                                   as 2)
``acq_search_alternate_i``  1      with warm: M = 4 and M = 8 on alternate frames,
                                   ignored in a cold search
``search_acq_done_o``       1      one-cycle result pulse, one per start
``search_acq_found_o``      1      a line passed the threshold, valid with done
``search_acq_offset_o``     32     offset of the line in FCW units, 0 without a line
``search_acq_m_log2_o``     2      M of the frames whose line was found, held from
                                   done to the next done
==========================  =====  =================================================

``search_acq_m_log2_o`` equals the M of the search when it does not alternate.
An alternating search that finds no line reports M = 8 there.

M-th power
~~~~~~~~~~

The input is first normalized by a power of two. The mean of ``|re| + |im|``
over a block of 256 samples gives an exponent ``e = floor(log2(sum)) - 8``,
clamped to 0..15, and the sample is scaled by ``2^(11 - e)`` so that its mean
``|re| + |im|`` lands between 2^11 and 2^12. Every search start begins a new
block and the search takes its gain when that block completes, so a sample
from before a return or an FCW move never sets it. The block also covers the
derotator and filter flush after an FCW move (96 samples). The search then lets
16 more samples pass, which clears the M-th power pipeline of the previous
gain. The first block after reset holds the stale matched-filter outputs of the
filter flush and sets no gain, so the first search after reset takes its gain
from the second block. M is taken at the start.

Three squaring stages follow (``bgl_freq_square``), each three 16x16 products,
one add and a requantization to 16 bits. They drop s = 12, 8 and 8 LSBs. For
M = 2 or 4 the later stages are bypassed with the same latency, so the output
rate and latency do not depend on M. An alternating search runs all three
stages and keeps a copy of the fourth power, delayed by three cycles like the
last stage, with a limiter of its own (below). The search selects one of the
two at the FFT input for each frame, from its first sample on.

A large input would overflow the 16-bit square, so each stage scales it by a
power of two first. With m the top bit of ``|re| | |im|`` of its input (in ones'
complement), a stage drops ``k = max(0, 2m + 3 - s - 14)`` more LSBs from both
rails of the square. Every rail is then at most 2^14, so the stages never
saturate, and the common scale keeps the phase. Only samples whose M-th power
lies far above the limiter below are scaled, because a scaled square keeps a
magnitude of at least 2^11. A fixed shift is not used because the squares
then saturated on about 2 % of the samples with M = 4 and 42 % with M = 8 in
the path bench (recorded in commit ``710b022``), and a rail clip distorted the
phase of the next square.

The M-th power is then multiplied by 4 and clipped on each rail to +-1023. This
limiter is intended. The M-th power of a pulse-shaped signal at four samples
per symbol is dominated by a few large samples (pattern noise), and clipping
well below their size raises the line against the spectrum mean. On a NumPy
model of the search (16 frames, 20 trials, recorded in commit ``d289718``) the
median peak-to-mean ratio rose from 3.1 to 3.9 for QPSK at Es/N0 6 dB with
M = 4, and from 2.0 to 5.2 for 8PSK at 15 dB with M = 8. The clipping is not a
requantization overflow, so it is not counted as a saturation. On a NumPy
model of this chain (16 trials per case, levels spread over the normalizer's
octave, recorded in commit ``710b022``) the scaling in the squares left the
median peak-to-mean ratio within 0.02 of fixed shifts for BPSK and QPSK at
6 dB with M = 4 and for 8PSK at 10, 15 and 20 dB with M = 8.

The level is set an octave above what the limiter alone would need. A
power-of-two gain leaves the level anywhere within an octave, so the M-th
power moves by a factor of 2^M against the fixed limit. With the mean
``|re| + |im|`` between 2^10 and 2^11, about 20 % of the M-th power samples
were clipped at the bottom of the octave and 73 to 86 % at the top, for BPSK
with M = 2, QPSK with M = 4 and 8PSK with M = 8. One octave higher, the
clipped share lies between 73 and 97 %. The two warm frames of the recorded
QPSK return of ``search_level_step`` (Verification) read their line at 1.94
times the mean in the RTL at the bottom of the old octave. A NumPy model of
the normalizer, squares and limiter, whose M-th power matched the RTL's on
every recorded sample, with a float FFT, gives 1.94 there, 3.31 at the top of
the old octave, and 3.31 and 3.80 at the two ends of the new one.

On the same model with synthetic signals (40 trials per level at four points
of the octave, roll-off 0.05, 0.20 and 0.35) the higher level lifted the
bottom of the octave where it lost most, 8PSK at 14 dB with M = 8 and eight
frames from a median of 2.5 to 4.5 at roll-off 0.20. It cost up to 14 % of
the median where the old level was best, for example QPSK at 6 dB with M = 4
and 16 frames reading 3.6 to 4.0 against 3.9 to 4.2 at roll-off 0.20. Where
the line sits near the threshold it was found less often: 8PSK at 10 dB with
M = 8 and 16 frames in 0 to 3 % of the trials against 3 to 12 %, and QPSK at
6 dB in a single frame at roll-off 0.35 in 30 to 40 % against 38 to 47 %.

No search point saturates on a normal signal, so a flag from the search means
an abnormal input, such as a level far above the one the gain was taken from.

FFT
~~~

``bgl_fft256`` is a radix-2^2 single-path delay-feedback pipeline: four stages,
each a butterfly with a delay of ``128 >> 2s`` (``bgl_fft256_bf``), a butterfly
with a delay of ``64 >> 2s`` that folds the trivial ``-j`` into its adders, a
rescaling, and for the first three stages a twiddle multiplier
(``bgl_fft256_twiddle_mul``). Bins leave in bit-reversed order and carry their
frequency index k.

- Each stage pair grows the word by two bits and is rescaled by 1/2 to 16 bits,
  which keeps white noise at its input level. The output is the DFT over 16.
  A line of amplitude A at the input reaches 16A, so inputs are kept under
  2^11 (the limiter gives at most 1023 per rail).
- Twiddles are exp(-j 2 pi e / 256) in Q1.15 (+1 is 32767) from
  ``bgl_fft256_twiddle_pkg``, generated by ``rtl/gen/gen_fft256_twiddle.py``.
  The exponent at position m = (L/2) k1 + (L/4) k2 + n3 of a stage of period L
  is ``n3 (k1 + 2 k2) 4^s``. The table read, the four products, the two sums
  and the rounding each take a cycle. The table is split at e = 128 into two
  halves of 128 words. Both are read with the low seven exponent bits and the
  top bit picks one in the read stage, so that neither inferred table is over
  the 4,096 bits that the layout flow accepts.
- The 128-word delay line of the first butterfly is 4,352 bits and sits in
  ``bgl_ram_1r1w`` (128 x 64, so it maps to ``fakeregfile_128x64``). Its read
  is issued with the sample and its output is registered once more before the
  butterfly. The other delay lines are flop shift registers enabled by the
  valid (127 words in all).
- A bin leaves 30 cycles after the sample that completes it, and a frame is
  complete 255 samples after its last sample. A checker asserts the fixed
  30-cycle valid latency and the bit-reversed order.
- Every stage passes two tags per frame along with its data: the search mark
  and a "real frame" bit. The frame before the first one after reset has
  both clear. Its outputs come from unknown delay-line contents, so rescaling
  saturations are only counted for real frames.

Against ``numpy.fft`` on white noise of 1,500 LSB RMS and on tones, the FFT
bench measured at most 2.9 LSB and 0.84 LSB RMS per rail (recorded in commit
``d289718``). Seven requantizations with unit power gain to the output predict
0.87 LSB RMS. The test bound is 4 LSB and 1 LSB RMS.

Frames and marks
~~~~~~~~~~~~~~~~

A frame is 256 consecutive samples at the FFT input (64 symbols). On a start
the search waits for its gain block and 16 more samples (see M-th power) and
for every frame still marked inside the FFT to leave it. It then marks the next
``search_frames`` input frames (0 counts as 1). A warm search with M = 8 marks
at least eight frames (see Warm search with M = 8), and one with M = 4 at least
two (see Warm search with M = 4). Only marked frames are accumulated, so a
restart in mid-search cannot mix two searches.

An alternating search marks ``F4 = max(F, 4)`` frames with M = 4 and
``F8 = max(F, 8)`` frames with M = 8, where F is ``search_frames``. Marked frame
k (from 0) takes M = 4 when k is even and below ``2 F4``, and M = 8 otherwise.
With F = 1 the order is 4, 8, 4, 8, 4, 8, 4, 8, 8, 8, 8, 8. F8 is never below
F4, so the last frame of the search is an M = 8 frame. The reasons for the
counts are given in Alternating warm search.

Bin mapping and accumulation
----------------------------

One bin is fs/256 in the M-th power domain. With fs = 4 Rs, +-Rs/8 is +-8M bins,
and a line at bin b means an offset of ``b 2^24 / M`` in FCW units.

============  ==============================  =====================================
quantity      value                           use
============  ==============================  =====================================
k             FFT index, 0..255               b = k for k < 128, else k - 256
mean          abs(b) <= 8M                    noise estimate, cold and warm
searched      abs(b) <= 8M (cold)             peak candidates
searched      abs(b) <= S = min(8M, W)        warm, W = warm_window >> (24 - log2 M)
kept          abs(b) <= 8M + 1                neighbours of an edge peak
address       b + 65                          accumulator, 131 words of 30 bits
============  ==============================  =====================================

An alternating search keeps two accumulations apart in the same 131 words.
Each keeps only its searched bins and their two neighbours, and each window is
clamped so that the two ranges never meet:

=====  ======================  ========  ===========  ======================
M      searched                kept      addresses    widest window
=====  ======================  ========  ===========  ======================
8      abs(b) <= min(W8, 41)   S + 1     b + 88       41 x 2^21 (0.080 Rs)
4      abs(b) <= min(W4, 20)   S + 1     b + 21       20 x 2^22 (0.078 Rs)
=====  ======================  ========  ===========  ======================

Here ``W8 = warm_window >> 21`` and ``W4 = warm_window >> 22``. A window of
+-w FCW units around the prediction is +-w M / 2^24 bins in the M-th power
domain (Rs/8, 2^27, is +-8M bins), so the reset window of Rs/128 (2^23) is +-4
bins with M = 8 and +-2 bins with M = 4. The M = 8 words lie at 46..130 and
the M = 4 words at 0..42. A checker asserts that each accumulation writes only its own words. A window
wider than the clamp is searched only up to it, and no bin of the window is
lost below about 0.078 Rs, which is ten times the reset window.

Bin power ``re^2 + im^2`` drops 8 LSBs (at most 2^23 per frame), and the first
marked frame of each accumulation overwrites its words, so the accumulator
needs no clearing. The accumulator is 3,930 bits and stays in flops behind
``bgl_ram_1r1w``. The alternation adds no word to it. A bin is read while its
power is rounded and written one cycle later. The same bin returns 256 samples
later, or 512 in an alternation.

Only the searched bins take part in the peak, but the mean is always taken over
all +-8M bins of the accumulation's own M. A narrow warm window holds few bins,
and most of them belong to the line itself, so its own mean would be no noise
estimate. The mean is summed from the bin powers of every marked frame as they
pass (one 38-bit sum per accumulation), not from the kept words, so an
accumulation needs to keep only the bins that can be the peak or its
neighbours. The sum equals the sum of the final bin totals, so cold and
single-M warm results do not depend on the alternation.

The alternation adds about 520 flops, counted from the declared registers:
130 for the fourth-power copy and its output, 120 for the second sum, peak and
count, 220 for the operands of both accumulations and the winner in
``bgl_freq_interp``, and 50 in the search control.

Detection and interpolation
---------------------------

During the last marked frame of an accumulation each final total of a
searched bin is compared with the running peak, and the bins of the mean are
counted. After the last frame of the search ``bgl_freq_interp`` runs one
shared restoring divider (38-bit dividend, 30-bit divisor, one bit per cycle)
and one digit-by-digit square root, so no divide operator is used.

1. mean = sum / count, for each accumulation (M = 4 first in an alternation).
2. ratio = 256 peak / mean, each peak over its own mean. An accumulation passes
   when its ratio is at least ``peak_threshold`` (Q8.8) and its peak is not
   zero. When both pass, the larger ratio wins, and a tie goes to M = 4. When
   neither passes, the search reports done with found = 0 and offset 0.
3. The neighbours ``P(b-1)``, ``P(b+1)`` of the winning peak are read from its
   own words, and its mean is subtracted from them and from the peak (floored
   at zero).
4. Their square roots give magnitudes ``a``, ``p``, ``c``. Without a window a
   tone between bins has ``|X(b+1)| / (|X(b)| + |X(b+1)|)`` equal to its
   fraction of a bin, so the fraction is ``d = c / (p + c)`` when ``c >= a`` and
   ``d = -a / (p + a)`` otherwise, to 10 fractional bits. A zero denominator
   gives ``d = 0``.
5. offset = ``(b 2^10 + d) << (14 - log2 M)``, exact in FCW units, with the
   M of the winner, which goes to ``search_acq_m_log2_o``.

A parabola through the three powers would be far off here. For a tone a
quarter bin from a bin centre it gives 0.02 bin.

On the NumPy model (150 trials per row, offsets uniform over +-Rs/8, Es/N0
6 dB, M = 4, recorded in commit ``d289718``) the detection and false-alarm
rates were:

======  =========  ==========  =========  ===========
frames  threshold  Pd BPSK     Pd QPSK    Pfa (noise)
======  =========  ==========  =========  ===========
16      2.0        1.00        1.00       0.01
16      2.5        1.00        0.95       0.00
24      2.0        1.00        0.99       0.00
32      2.5        1.00        0.98       0.00
======  =========  ==========  =========  ===========

QPSK misses come from lines half a bin off, where the rectangular window loses
3.9 dB, so more frames help less than a lower threshold. We suggest 16 frames
and a threshold of 2.0 (0x0200) for cold acquisition at 6 dB. The register
defaults are set elsewhere and were not tuned here.

Search latency
--------------

At one sample per cycle a search of F frames takes, from the start pulse to
done:

=================================  =========================================
part                               length
=================================  =========================================
gain block and guard               256 and 16 samples and a few cycles
frame alignment                    0 to 255 samples to a frame start
marked frames                      256 F samples
last frame through the FFT         255 samples plus 29 cycles
bin power and peak                 5 cycles
mean, ratio, roots, interpolation  181 cycles (found), about 85 (not found),
                                   about 85 more in an alternation for the
                                   mean and ratio of M = 4
total, found, F = 16               4,838 to 5,093 cycles, 4,863 and 4,911 seen
=================================  =========================================

The two seen totals were recorded in commit ``710b022``.

An alternating search marks ``F4 + F8`` frames, 12 with F = 1 and 32 with
F = 16. With F = 1 its result comes 3,900 to 4,160 cycles after the start
(975 to 1,040 symbols at one sample per cycle), against 2,790 to 3,045 cycles
for a warm search with M = 8 alone, so the alternation costs four frames (256
symbols). The unit tests saw 4,095 cycles at every start but the first after
reset, which waits for a second gain block (4,403 cycles, recorded in commit
``762f084``).

A start while marked frames are still inside the FFT waits up to two more
frames (5,181 cycles were measured for a restart, recorded in commit
``d289718``). At lower sample rates the
sample counts stretch and the 215 cycles of fixed processing do not.

Acquisition controller
----------------------

``bgl_acq_ctrl`` holds the path state (``acq_state_e``) and the FCW. The FCW
never moves in ``ACQ_TRACK``, and every move is followed by a step to the
carrier loop (below). Gear outputs are 1 for the tracking gear.

The controller is split in five modules:

- ``bgl_acq_ctrl`` keeps the sequencer, with the input qualification, the
  transitions, the FCW and every output to the search, the loops, ingest and
  frame sync. It is the unit that is laid out, with the others inside it.
- ``bgl_acq_timers`` keeps what counts time or compares against a window,
  which is the blockage, trial and retry timers with their limit flags, the seed wait,
  the warm window lock clear and the offset store handshake (entry, confirm,
  track, restart, total frequency and the prediction request).
- ``bgl_acq_line_timer`` counts the line timer in input samples, with its
  backoff, the UW spacing floor and the hold of a held line (Line timer and
  the other M = 8 line).
- ``bgl_acq_step`` times the FCW step to the carrier loop.
- ``bgl_acq_stale_flag`` marks an input stale from a restart of its source
  until the input is seen low. The controller has one each for the carrier
  lock, the timing lock, the frame lock, the line check verdict and the line
  check's search reading.

The sequencer decides once per cycle and hands its decision to
``bgl_acq_timers`` as one-bit strobes. The search result, the timer limits and
the FCW of the other M = 8 candidate are registered before the sequencer uses
them, so the longest path is the sequencer decision, the FCW select and one
32-bit subtract. The bounds that the search reading sets for the found line
are registered ahead too, so the search result meets only comparators and
one add before its register (Search reading below). A search result that arrives in the cycle of a new search
start, or while that start is still out, belongs to the abandoned search and
is dropped.

FCW steps
~~~~~~~~~

Carrier recovery subtracts a step from its integrator when the FCW moves, so
that the total frequency (FCW plus integrator) stays the same. The step must be
taken by the symbol centred on the first sample derotated with the new FCW.
The matched filter turns its output to the new frequency over its span, and
that span is centred on this sample, so the loop phase follows the signal
after the transition with no error left. A step taken n symbols early or late
leaves a phase error of n times the step per symbol, which the loop then pulls
out.

The step therefore leaves the controller after two waits, counted from the
first cycle with the new FCW: ``STEP_DELAY_SAMPLES`` sample valids at the
derotator input (``sample_valid_i``), then ``STEP_DELAY_CYCLES`` cycles. It is
a one-cycle ``acq_crec_step_valid_o`` two cycles later, and ``acq_crec_step_o``
is the FCW change since the last step sent. ``bgl_demod_path`` sets 35 samples
and 22 cycles.

- The symbol centred on sample s is strobed when sample s + 34 enters the
  derotator (filter centre 32 samples, interpolator 2 samples).
- It reaches carrier recovery 26 cycles later (derotator 8, matched filter 6,
  interpolator 12), so the step arrives two cycles ahead of it.

The samples and the cycles are counted apart, so the step lands on the same
symbol at every sample rate. A move during the wait starts it again, and the
step then carries both moves, so only one step is out at a time. A move that
comes with a reseed (a cold line found, a warm start, the M = 8 retry) sends no
step and drops one that is still waiting, because the reseed clears the
integrator. So does the reseed of a warm line found with another M (Seed form
and hunting order). A load that leaves the FCW unchanged sends nothing. A step
may still arrive after the path has reached ``ACQ_TRACK``.

Carrier recovery clears its lock two cycles after a reseed, and its detector
keeps its state while held. The controller therefore ignores the carrier lock
after a reseed until it has seen it low, so a lock from before the reseed ends
neither settling nor a trial.

``warm_step_tracking`` measured the timing (QPSK at Es/N0 16 dB, a warm result
of 0.006 Rs applied while the loop runs, recorded in commit ``710b022``). The
figure is the largest mean of the carrier phase error over 16 symbols, from 16
symbols before the step on.

==========================  ============================  ===========
delay, samples and cycles   symbol taking the step        phase error
==========================  ============================  ===========
0 and 0                     14 symbols before the centre  24.1 deg
19 and 22                   4 symbols before              7.7 deg
35 and 22 (path setting)    the centred symbol            3.5 deg
51 and 22                   4 symbols after               9.4 deg
67 and 22 (whole span)      8 symbols after               16.1 deg
==========================  ============================  ===========

Before the step the same mean reached 4.1 deg on noise alone.

States
~~~~~~

===========  ===========================================================
state        behaviour
===========  ===========================================================
ACQ_IDLE     path disabled or waiting for its first sample, both loops held,
             carrier lock held clear, roll-off follows the register
ACQ_COLD     search +-Rs/8 around ``base_fcw`` with M_acq and roll-off 0.35,
             timing runs in its acquisition gear, carrier held, the line
             check reads the carrier's offset from ``base_fcw``
ACQ_WARM     search the stored window around the offset store's prediction
             with the entry's orders while timing and carrier run from a
             restart and a warm-form re-seed (the carrier held for the seed
             wait after a gap past ``phase_gap_ticks``). Each loop takes its
             tracking gear on its own lock, and the carrier lock detector is
             held clear while the loop lies outside the window
ACQ_SETTLE   FCW set, each loop takes its tracking gear when its own lock
             detector asserts (the carrier loop at its next settled window)
ACQ_TRACK    both locks, both tracking gears, FCW still
ACQ_BLOCKED  both loops held, FCW still, gap counted in ticks, and after the
             return or a carrier change also the wait for the store's
             prediction
===========  ===========================================================

Transitions
~~~~~~~~~~~

Disable goes to ``ACQ_IDLE`` from any state. From ``ACQ_IDLE`` the path's
next input sample starts a cold search, both after reset and after enable, so
the search takes SEARCH, SEARCH_WINDOW, M_acq, the roll-off and ``base_fcw`` as
they stand when that sample arrives. In every other state ``restart`` starts a
cold search at once. The other transitions are these.

==================  ============================================  ===================
from                event                                         to
==================  ============================================  ===================
COLD                line found: FCW += offset, or the other       SETTLE
                    candidate on the search reading, cold
                    re-seed, roll-off
COLD                no line                                       COLD (new search)
COLD                frame lock on the held loop, the search left  SETTLE or TRACK
                    a line (restart and enable included, not a    (line back, no
                    trial)                                        reseed)
WARM                line found: FCW += offset and a step, or a    SETTLE
                    warm re-seed when the found M differs
WARM                no line (``warm_fail``)                       COLD
SETTLE              timing and carrier lock                       TRACK
SETTLE              no lock 1,024 sample valids after a warm      COLD
                    line and no frame lock (``warm_fail``)
SETTLE, TRACK       line timer or retry window over without       SETTLE (retry) or COLD
                    frame lock, or the line check off the
                    carrier with carrier lock (first verdict, or
                    two in a row after one on the carrier)
SETTLE              no carrier lock for W on a line with frame    SETTLE (re-seed on
                    lock and a steady tracking lock seen on it    the line: FCW to the
                                                                  recorded total, warm
                                                                  form, frame sync
                                                                  restart)
SETTLE              the same, after a re-seed whose W passed      COLD
                    with the timing lock held
TRACK               a lock drops                                  SETTLE
COLD, SETTLE,       CTRL carrier select differs from the entry    BLOCKED (then the
TRACK, WARM                                                       prediction)
COLD, SETTLE,       blocked (not in a trial)                      BLOCKED
TRACK, WARM
BLOCKED             unblocked, was tracking, age <= both limits,  TRACK (no restart)
                    same carrier selected
BLOCKED             unblocked, was tracking, phase limit < age    SETTLE (timing
                    <= short limit, same carrier selected         restart only)
BLOCKED             unblocked, was settling, age <= short limit,  SETTLE (no restart,
                    same carrier selected                         gears kept, timing
                                                                  restart past the
                                                                  phase limit)
BLOCKED             unblocked otherwise: prediction requested,    WARM
                    entry valid and not stale
BLOCKED             prediction misses (invalid or stale)          COLD
BLOCKED             still blocked, trial due                      COLD (trial)
==================  ============================================  ===================

The age is the number of ticks since the last cycle in which both loops held
lock in their tracking gears (Gap limits below).

A cold search start pulses ``acq_search_start_o``, ``acq_timing_restart_o``
and ``acq_fs_restart_o``, and a found cold line pulses ``acq_crec_reseed_o``.
A warm start pulses all four and moves the FCW to the prediction, and its
reseed clears the integrator. A resume past the phase limit pulses
``acq_timing_restart_o`` alone.

Three flags go with each timing restart:

- ``acq_timing_measure_o`` with every cold search start, so the timing
  tracker measures the rate from its slope.
- ``acq_timing_prior_o`` with a warm start whose age was at most
  ``phase_gap_ticks``, so the held timing phase is weighted against the first
  estimates (never with a cold search start or a resume). A warm start
  without it also raises ``acq_crec_hold_o`` for the seed wait (Warm
  reacquisition).
- ``acq_timing_rate_load_o`` with every warm start, with the entry's rate on
  ``acq_timing_rate_o``. The stored rate was learned under the trust rule of
  the offset store, while the tracker's own rate may come from a lock that
  was never trusted, such as one on noise before the gap.

The controller counts four events.

- ``cold_acq`` when a cold search (or trial) finds its line.
- ``warm_acq`` when a warm search finds its line.
- ``warm_fail`` when a warm search finds nothing or its line gives no lock in
  time (Warm lock wait).
- ``blockage`` on every entry to ``ACQ_BLOCKED`` for a blockage (a carrier
  change counts none).

A search that is started and finds nothing is not counted.

Ingest tags its first samples after reset as blocked until its detector has
judged full windows. The controller ignores the blocked tag until it has been
clear once, so the start-up neither enters ``ACQ_BLOCKED`` nor counts a
blockage. The first cold search starts with the first sample, which is tagged.

A disable holds both loops, pulses ``acq_timing_restart_o`` and
``acq_fs_restart_o``, and holds ``acq_crec_lock_clear_o`` from the next cycle
until the path leaves ``ACQ_IDLE``. The restart clears the timing lock and the
hold keeps the estimator from a new one, and the clear keeps the held carrier
loop from reporting the lock it had.

The roll-off is 0.35 during a cold search (design review R22), the register
value from the moment a cold line is found or a warm search starts, and it does
not change in ``ACQ_SETTLE``, ``ACQ_TRACK`` or ``ACQ_BLOCKED``.

Acquisition trials through a blockage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A blockage detector whose reference was learned at a higher level can stay
blocked after the signal returns weaker, for example 9 dB weaker out of a
tunnel into rain. After ``trial_delay_ticks`` of blockage the controller
starts a cold search anyway, and repeats one every ``trial_period_ticks``.

- While a trial runs, ``acq_ingest_trial_o`` is high and ingest passes its
  samples on with the blocked tag clear, so that timing, carrier recovery and
  frame sync work as on any signal.
- The detector, its reference and the AGC and DC holds still follow the tag,
  and the controller still sees it on ``blocked_i``, so the path stays in its
  blocked view until the trial locks.
- A trial ends when its search finds nothing, when its period runs out without
  lock, or when both loops lock after its reseed.
- Lock pulses ``acq_ingest_reload_o``, so that ingest reloads its reference
  from the present energy and drops the tag. The trial signal falls when the
  controller sees the tag clear, so no sample in between is tagged.

``trial_delay_ticks = 0`` disables trials, and ``trial_period_ticks = 0`` lets
a trial run until lock or a failed search. The reset value, 3,000,000 ticks
(3 s), is above the longest blockage of the reacquisition target (2 s),
because a signal that comes back at full level during a trial is acquired by
the trial's cold search and not by a warm one.

Line timer and the other M = 8 line
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bursts are contiguous and a payload can be 2,040 bytes of BPSK, so two UWs
can be 16,480 symbols apart, far past the cold budget of 2,048 symbols. A
missing UW therefore cannot tell a wrong line from a right one in time. We
keep a line that both loops hold on the carrier until its next UW and header,
and leave early only a line that gives no lock, that loses its lock before it
is steady or that the line check puts off the carrier.

The line timer counts input samples at the derotator input
(``sample_valid_i``, four per symbol) and not ticks, so every rule holds at
every symbol rate.

- It counts unblocked samples in ``ACQ_SETTLE`` and ``ACQ_TRACK`` and stops
  in every other state.
- It is cleared when a search starts, when a cold or warm line loads the FCW,
  when the retry loads the other line, at a re-seed on the line (below), when
  the carrier lock comes back on a line that is re-seeded without it, in
  every cycle with both frame lock and the carrier lock, when the line becomes
  held or stops being held, when the first verdict of the line comes with
  both loops locked (``line_judged``), and at a resume past
  ``phase_gap_ticks`` with both loops locked (``line_resumed``). Moving between
  settling and tracking does not clear it, because a false lock on a wrong
  line drops and returns every few hundred symbols at moderate Es/N0.
- No exit is taken while frame sync has a UW whose header is not yet
  decided (``frame_header_busy_i``), so a burst found late on a line is read
  to its header.

A line qualifies when both loops lock and the carrier lock is steady
(``carrier_steady_i``, at least 6 of the detector's last 8 windows above the
threshold). It stays qualified until a lock falls or the line changes. On
noise a window passes about one time in 45, so a chance lock on a noise bin
never qualifies. At the lowest Es/N0 of BPSK and QPSK a window of a right
line passes only 75 to 85 % of the time, so such a line may take longer than
W to become steady. Steadiness is therefore needed only to hold a line, and
a line with both locks is kept while it waits for its first verdict. The
locks are taken as the controller filters them, so a lock not yet seen low
since the last reseed or restart counts as none.

The line check (``bgl_acq_line_check``, beside the controller in
``bgl_demod_path``, see Line check below) gives a verdict at the end of each
block of 4,096 counted samples in settling and tracking. The verdict is off
the carrier when the spectral centre of the matched-filter output lies more
than Rs/(2M) from the carrier loop's frequency, M being the hunting order. A
decision-directed loop locks at the alias lines k Rs/M as well as on the
carrier, and the check tells them apart. The controller pulses
``acq_check_clear_o`` with every line change, and ignores a verdict or strobe
not yet seen low since then, as it does for the locks.

- A line with both locks and no verdict yet is judged and not left by the
  timer, steady or not. The first verdict comes 4,224 counted samples (128
  skipped and one block) and at most 56 cycles after the line change. If
  both locks hold then, the count starts again.
- A qualified line that has had a verdict on the carrier is held. Its count
  starts again, and it is left after HOLD = 67,072 samples (16,768 symbols)
  without frame lock. HOLD is the longest UW spacing (UW, header and 2,040
  bytes of BPSK, 16,480 symbols), the next UW and header, and 128 symbols,
  derived from the framing constants of ``bgl_pkg``.
- The first verdict of a line decides alone. Off the carrier, it leaves the
  line at once. A line that has had a verdict on the carrier is left only on
  two verdicts off the carrier in a row, counted on ``check_strobe_i``. Both
  exits wait while the carrier lock is clear, frame lock is set or a header
  is being read, and count in the backoff as a timer exit does.
- Any other line is left after W samples. A line with both locks and a
  verdict on the carrier that is not yet steady therefore gets W from its
  first verdict to become steady.

A chance lock on a noise line is judged while it lasts. When it falls before
the first verdict, the count has run on from the search result, so the line
is left at once if it is past W, and the lock costs no more than its own life
(at least 8 windows below the threshold at the reset CARRIER_LOCK).

A resume past ``phase_gap_ticks`` restarts the timing window, so the timing
lock falls about two cycles later. A line still awaiting its first verdict,
whose count runs from the search result, would then be left at the return.
Such a resume therefore starts the count again when both loops were locked,
and the line gets W from the return to lock again and be judged.

A held line that loses a lock is no longer held. Its count starts again, so
it gets W to lock again, and with both locks and a steady lock back it is
held again on the verdicts it had. A held line whose lock is no longer steady
stays held while both locks hold. One verdict off the carrier changes nothing
for a line that has had one on it.

W is 2,048 x 2^k samples (512 x 2^k symbols). k counts the exits to a cold
search on the timer or on a verdict since the last frame lock in
``ACQ_WARM``, ``ACQ_SETTLE`` or ``ACQ_TRACK``, restart or enable, and stops at
6 (32,768 symbols), so a path on noise searches less often. The other M = 8
line gets the same W as the line before it. W is also at least the longest
spacing seen between two UWs found within one frame lock, plus 512 samples
(128 symbols). The spacing is kept from one restart or enable to the next. It
comes from ``frame_uw_found_i``, which pulses once per valid header, so a
burst whose header fails or whose UW is missed adds its length to the spacing
of the next one.

Frame lock keeps a line only while the carrier lock holds. In a fade that
ingest does not tag (the signal down with the noise up, so the window energy
stays high) the loops run on noise while the flywheel keeps frame lock for up
to four UW spacings. After a missed UW carrier recovery also runs the rest of
that burst at M = 8 with its lock detector held, so the loop can neither lock
nor be judged before the next header, which can be 16,480 symbols away.
Leaving such a line for a cold search is no cure either. The search would
run on noise through the fade, and one that straddles the return can take a
noise line, which at 0.1 Rs from the carrier still reads on it to the line
check.

We therefore re-seed a confirmed line on its own frequency. The controller
records the total frequency (the FCW credited to the loop plus the
integrator, as the offset store takes it) in every cycle of a steady lock
while the controller asks for the tracking gears, from the line's load on.
The gear asked for can lead the gear carrier recovery has taken, so a record
can come from a loop still pulling in under the acquisition gear. A line on which frame lock has
been seen and which has such a record is re-seeded on the line when it has
had no carrier lock for W, taken as 2,048 x 2^k samples with no spacing floor
(k is 0 on a line with frame lock):

- the FCW is loaded with the recorded total, and the carrier loop is
  re-seeded in the warm form with a rate bound of zero, so its integrator
  starts at zero there and the seed sets the phase only;
- the carrier loop takes its acquisition gear, and frame sync restarts, which
  returns carrier recovery to the hunting M with its lock detector running;
- the path stays in ``ACQ_SETTLE`` and the count starts again. No search
  starts and no acquisition event is raised, and the line keeps its verdicts,
  its record and its frame lock mark (``line_framed_q``).

The re-seed repeats every W until the carrier lock is back, so the loop
starts again from the carrier at most 512 symbols after a return, having
walked on noise for at most 512 symbols. The count starts again when the
carrier lock comes back, so the line has a whole W, with its spacing floor,
to become steady and be held again before the timer could end it. A header
being read holds the re-seed off, a trial through a blockage never re-seeds
its line, and the RETRY window, which counts on from the fall of frame lock,
still ends the line with a cold search. On the same inputs both locks came
on the carrier 296 and 240 symbols after the return and stayed there
(``top::long_fade_qpsk_8db5_*``), and 109 to 184 symbols after it at QPSK
20 dB (``top::long_fade_s*``).

A carrier that comes back from such a fade outside the acquisition gear's
pull-in from the record (0.02 Rs off at QPSK 20 dB, for one) is never found
by the re-seeds, and with ``retry_ticks = 0`` the path would stay on the line
for good. This is the untagged form of a return outside the stored window.
The timing lock tells the two cases apart. In a fade it comes and goes with
the noise, while after a return it holds. So a re-seed made with the timing
lock, whose whole W then passes with the timing lock held and no carrier
lock, has missed (``reseed_timed_q`` still set when the count reaches W). The
controller then leaves the line for a cold search instead of re-seeding it,
whatever the RETRY window says, and the exit counts in the backoff as any
other on the timer. One missed re-seed is enough, because the exit then comes
at most 2 W after the timing lock returns and a two-frame cold search still
ends within the cold budget of the return. A re-seed made without the timing
lock, or whose W sees it fall, is followed by another re-seed, so the
re-seeds in a fade keep their use for a return on the record. A fade in
which the timing lock holds for a whole W after a re-seed ends the re-seeds
too, and the path then searches cold through the rest of the fade. With the
carrier back 0.02 Rs off after the same 3,000-symbol fade at QPSK 20 dB and
two-frame searches, both locks came on the carrier 1,084 to 1,272 symbols
after the return and stayed there, with ``retry_ticks`` at its reset value
and at 0 (``top::long_fade_return_off_*``). With the reset 16-frame search,
whose cold search alone takes about 1,340 symbols, the same three returns
locked 2,096 to 2,415 symbols after the return, past the cold budget counted
from the return (a run outside the suite).

The RETRY window (``retry_ticks``) stays as an outer limit, for held and
judged lines too. It counts ticks in ``ACQ_SETTLE`` and ``ACQ_TRACK`` from the
search result, the retry of the other line or the fall of frame lock, and is
cleared in every cycle with frame lock, carrier lock or not. The held
changes, the first verdict and the re-seed on the line do not clear it. At
1 Msym/s, the lowest rate, its reset value of 20,000 ticks (20 ms) covers HOLD for a line held within 3,232 symbols of its start, which
includes one held at its first verdict. ``retry_ticks = 0`` disables it, and
the line timer cannot be disabled.

The M-th power also has lines at ``M df + k Rs``. In the M = 8 window of +-Rs
one of them is always present, and the search picks it about half the time on
the model. The carrier loop cannot see the resulting Rs/8 error, but the line
check can, and frame sync finds no UW. When the line timer or the RETRY window
runs out, or a verdict puts a locked line off the carrier, the controller
therefore tries the other candidate, ``Rs/M`` nearer the window centre, if all
of these hold:

- the line came from a cold search;
- the candidate lies within +-Rs/8 (with M = 8 it always does, with M = 4 only
  at the window edge);
- the candidate has not been tried;
- frame sync has not locked since the line was taken.

Otherwise a cold search from ``base_fcw`` follows. A frame lock confirms the
line, so a confirmed line that loses its UWs is searched again cold, unless it
has lost the carrier lock and is re-seeded on the line (above). A frame
lock that has not been seen low since the last ``acq_fs_restart_o`` belongs to
the line before and confirms nothing. The retry re-seeds the carrier loop,
sends frame sync back to hunting and starts both counts again. In a trial
through a blockage the RETRY run-out abandons the trial, and the line timer
does not count there because the path is blocked.

The budgets of a wrong line and of a right one at the lowest Es/N0 are
these:

- A wrong eighth-power line taken by the reset 16-frame search is swapped for
  the carrier at the search result (Search reading above).
  ``top::cold_line_customer`` (8PSK at 14 dB, carrier -0.04995 Rs, 42.8 ppm)
  took the carrier at symbol 1,390 and had both locks at 1,559, and the
  diversity build's paths at 1,547 and 1,528.
- A wrong eighth-power line (``top::wrong_line_*``, 8PSK at 22 dB, M_acq = 8,
  two-frame searches, the first line taken about 490 symbols after the first
  sample) locks about 95 symbols after it is taken. With both locks it is
  judged, and its first verdict, about 1,070 symbols after it was taken,
  retries the other line, which locks about 95 symbols later. In
  ``wrong_line_p0880`` the wrong line was taken at symbol 490 and locked at
  584, the verdict retried at 1,559, and both locks were on the carrier at
  1,653, within the budget of 2,048 with about 400 symbols to spare. A wrong
  line that reads on the carrier at its first verdict (at most one block in
  4,000 at 22 dB, 38 to 89 at 6 dB) needs two verdicts off in a row after it,
  which is past the cold budget.
- A right QPSK line at 6 dB was measured on the path testbench with the
  reset 16-frame search, at the five offsets and seeds of
  ``acquisition_qpsk_6db``, with an uncommitted probe of the controller's
  signals (RTL of ``641c8b0``). The line was taken at symbol 1,375 and both
  locks came 99 to 227 symbols after the reseed (1,475 to 1,603 symbols
  after the first sample, within the cold budget). The
  carrier lock was first steady 323 to 835 symbols after the reseed, and the
  first verdict held the line 1,064 symbols after it was taken. In two of the
  five runs the lock became steady only after W ended (512 symbols after the
  line was taken), and the line was kept only because frame sync locked on
  the first UW and header 451 symbols after it was taken. Such a line is now judged until its
  first verdict and then gets W from there to become steady.

Search reading
~~~~~~~~~~~~~~

The first verdict comes about 1,056 symbols after a line is taken, and the
reset 16-frame search ends about 1,340 symbols after it starts, so a wrong line
left at its first verdict would be left only about 2,440 symbols after the
first sample. We therefore judge the found line already at the search result,
with data taken during the search.

A cold search holds the FCW at ``base_fcw`` for its whole length, so the line
check, which counts in ``ACQ_COLD`` too, reads the carrier's offset from
``base_fcw`` there (Line check below). It reads the search in quarters of 512
counted samples for as long as the search runs, and keeps the angles of the
last eight. The reading has two halves, each the mean angle of four quarters:

- the recent half is the last four quarters (2,048 samples);
- the early half is the four quarters before them, or the first four while
  fewer than eight quarters have been read, so the two overlap in a short
  search.

A reading exists from the fifth quarter on (2,560 counted samples). The
reading follows the end of the search, which is where a search longer than
the reading finds its line, and it lags the search's last samples by less
than one quarter and the CORDIC time.

At a cold result with a reading, the controller takes one of the two lines
Rs/M above and below the found line instead of the found line when all of
these hold:

- both halves lie more than Rs/(2M) from the found line;
- both halves lie at most Rs/(2M) from that candidate;
- the candidate lies within +-(Rs/8 + Rs/(64M)).

The readings name the candidate, so a carrier just across ``base_fcw`` from
the found line at the window edge is taken too, as with M = 8 and the carrier
at +Rs/8, where the search can take the alias at ``base_fcw``. The window
test allows one M-th power bin because the found offset is interpolated. The
candidate is then loaded with the cold re-seed, as the found line would be,
and counts as tried, so its own exit is a cold search. Otherwise the found
line is taken as before, and its verdicts and retry are unchanged. The
controller registers each half plus -3, -1, +1 and +3 times Rs/(2M), the two
candidate FCWs (``base_fcw`` -+ Rs/M) and the two window limits while the
search runs, so the result meets only comparators and one add. A reading from
before the search start, not yet seen low since the check was cleared, is
ignored, as are the verdicts.

A search that counts fewer than 2,560 samples gives no reading, and its line
is judged by the verdicts alone. Ingest tags its first samples after reset
blocked while its detector fills, and the line check counts those, so the
first search after reset is read as any other. A search of F frames ends
about 320 + 64 F symbols after its start, and the reading needs 672 symbols
with the skip, so it exists from about 6 frames on. A search of up to 7
frames ends early enough for its first verdict, and the retry's lock about
130 symbols later, to come within the cold budget, and from 8 frames on the
reading is needed.

Noise pulls each half towards 0, by about 1.5 % of the offset at 14 dB and
7.5 % at 10 dB. A half that is partly noise, because the signal came on
during the search without a blockage tag (start-up on noise, the return from
an untagged fade, a trial through a blockage), reads nearer 0 and so fails the
first condition unless the signal fills most of the reading. The rates below
come from a NumPy model of the reading (8PSK, transmit roll-off 0.20, receive
0.35, four samples per symbol, quarters and halves as above, the found line
on the carrier for "right" and Rs/8 off it for "wrong").

=====================================  =============================  ==============================
case                                   right line swapped             wrong line swapped for carrier
=====================================  =============================  ==============================
14 dB, 5 quarters, -0.12 to +0.12 Rs   0 to 5 of 2,000 per offset     1,972 to 1,984 of 2,000
14 dB, 8 and 12 quarters               0 to 1 of 2,000                1,970 to 1,987 of 2,000
10 dB, 5 quarters                      2 to 7 of 2,000                1,967 to 1,980 of 2,000
10 dB, 8 and 12 quarters               0 to 1 of 2,000                1,961 to 1,978 of 2,000
QPSK 6 dB, M = 8, 5 quarters           8 to 37 of 2,000               1,858 to 1,967 of 2,000
QPSK 6 dB, M = 8, 10 quarters          0 to 3 of 2,000                1,848 to 1,939 of 2,000
=====================================  =============================  ==============================

Each half had a standard deviation of 0.022 to 0.023 Rs against the
threshold of 0.0625 Rs. QPSK was modelled at +-0.06, +-0.09 and +-0.12 Rs.
Its rates are highest near the window edge,
where the pull towards 0 is largest, and such a search rarely finds a line at
all (Warm search with M = 8). A right line that is swapped is taken to its alias,
which the first verdict then leaves for a cold search, past the cold budget. A
wrong line that is not swapped is left at its first verdict, also past it.

With the signal present only over the end of a 16-frame search (10 quarters
read, 500 searches per case at 14 dB, the reading taken at the search's end),
a right line at 0.09, 0.11 and 0.12 Rs from ``base_fcw`` was swapped for its
alias as follows. A search rarely finds a line from so little signal, but
when it does, the swap follows.

=================================  ========  ========  ========
signal over the last               0.09 Rs   0.11 Rs   0.12 Rs
=================================  ========  ========  ========
2,560 samples (half the search)    2         2         0
1,536 samples                      16        34        32
1,024 samples                      97        181       223
512 samples                        242       398       433
=================================  ========  ========  ========

Only a right line more than Rs/16 from ``base_fcw`` with M = 8 is exposed,
because with M = 4 the candidate lies inside the window only at its edge. The
path bench runs the onset cases (``path::cold_onset_late_8psk``, signal from
symbols 950 and 1,150 of the reset search; ``path::cold_onset_long_search_8psk``,
63-frame searches with the signal from symbol 2,000, three seeds).

A noise line that the search takes is swapped when its candidate happens to
lie within Rs/(2M) of the reading. The retry would take the same candidate
one verdict later, so the swap only brings that exit forward. Because the
candidate test is the found line's alias relation (the found line within
Rs/(2M) of the reading plus or minus Rs/M), a stricter relation would need a
tighter bound, which would leave more wrong lines unswapped.

Frame lock during a cold search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cold search holds the carrier loop, and the FCW move to ``base_fcw`` is
credited to the integrator, so the held loop keeps demodulating the line it
left and frame sync, restarted with the search, can lock on it. Such a lock
proves the line. When a cold search is entered from ``ACQ_WARM``,
``ACQ_SETTLE`` or ``ACQ_TRACK``, restart included, or the path is disabled
there, the controller keeps that line's FCW and hunting M. It keeps them
through the idle wait, the cold search at the enable, and the cold searches
after it that find nothing, a restart or a disable during them included.
Frame lock during any of them takes the path back (``GO_LINE_BACK``). A
restart or an enable therefore returns to the old line only when frame sync
locks on it again during the search, and a line that gives no frame lock is
still searched afresh. The first search after reset and a cold search at a
return hold no line.

The way back does the following:

- the FCW returns to the line's, with its step credited to the integrator as
  for any FCW move without a reseed, so the total frequency stays;
- the register roll-off and the line's hunting M return, and the carrier hold
  is released, with no reseed;
- frame sync is not restarted, so it keeps its lock and the burst it reads;
- the path goes to ``ACQ_TRACK`` if both loops lock and to ``ACQ_SETTLE``
  otherwise. The carrier lock is held clear during the search, so in
  practice it settles and then tracks at the next lock window.

The line is then confirmed by the frame lock and k is cleared. A blockage,
a carrier change or a trial run-out in the same cycle takes precedence, as in
the rest of ``ACQ_COLD``. The search keeps running in the search unit, and
its result comes in ``ACQ_SETTLE`` or ``ACQ_TRACK``, where it is ignored. The
next search start restarts the unit, and a result that meets it is dropped as
before. A trial holds no line, and frame lock in one ends nothing, because a
trial's line is taken only with its own search result.

The counts and the limit are registered. The limit is the larger of the
backoff and the spacing floor, or HOLD for a held line, taken two cycles after
any of them changes, and the run-out flag is compared one cycle ahead of the
sequencer, as for the other timers. A change of the held state, a first
verdict and a resume clear the count in the same cycle, so the late limit
never ends a line early.

Line check
~~~~~~~~~~

``bgl_acq_line_check`` tells a line on the carrier from a line that the M-th
power puts ``k Rs/M`` away from it, with any modulation. A decision-directed
M-PSK loop derotated ``k Rs/M`` off the carrier sees the rotation of
``2 pi k/M`` per symbol as data and locks as well as on the carrier, so
neither lock detector can tell the two lines apart. The spectrum of the
matched-filter output can.

After derotation the signal keeps a residual df. The matched-filter output
then has the spectrum ``|P(f)|^2 |P(f - df)|^2``, which is symmetric about
df/2 because both ends use the same roll-off, while the noise after the
filter is symmetric about 0. The lag-one autocorrelation at four samples per
symbol, ``A = sum y[n] conj(y[n-1])``, therefore has the angle
``2 pi (df/2) / (4 Rs)``, which is ``FCW(df) / 2^17`` in phase units
(2 pi = 2^16). The carrier loop integrator holds the residual that the loop
tracks, so on the carrier the angle of A equals the integrator over 2^17. On
a line ``k Rs/M`` off it is ``8,192 k/M`` units away from it, because
``k Rs/M`` is ``2^30 k/M`` in FCW units.

The unit works as follows.

- A sample counts when it is valid, ``run_i`` is high, it is not blocked and
  the first 128 valid samples with ``run_i`` high after a clear or reset have
  passed. The skip covers the coefficient switch of the matched filter and
  the FCW move of a new line or of a search start. The blocked tag counts
  only once a valid sample without it has come after reset, so the tag that
  ingest sets on its first samples after reset does not stop the count.
- A block is 4,096 counted samples (1,024 symbols), and blocks follow one
  another from the clear. ``run_i`` low pauses the count and keeps the
  partial block.
- A product ``y[n] conj(y[n-1])`` is added only when both samples counted,
  so no product spans a blocked sample, a gap in ``run_i`` or the skip. A
  product belongs to the block of its later sample.
- Both factors are the samples rounded to 11 bits (a right shift of 6,
  half to even). The matched-filter output lies near the AGC target, so
  the rounding noise is about 50 dB below the signal, and the four
  multipliers are less than half the size of 16 x 16 ones.
- At the end of a block both sums (35 bits) are shifted left together until
  one of them has no redundant sign bit, rounded to 17 bits and handed to a
  sequential vectoring CORDIC of 16 iterations, one per cycle. A block whose
  sums are both zero reads an angle of 0.
- The angle is compared with the integrator taken three cycles after the
  last counted sample of the block. The comparison is made modulo 2 pi at
  the resolution of the integrator (the angle times 2^17 against the
  integrator) and needs no rounding.
- ``off_o`` is set when the two differ by more than ``Rs/(2M)``, which is
  ``4,096 >> log2 M`` phase units. ``m_log2_i`` is taken at the same time
  as the integrator, and 0 acts as M = 2.
- ``verdict_valid_o`` and ``off_o`` change only at a verdict or a clear. A
  verdict reaches them 23 to 56 cycles after the last counted sample of its
  block, depending on the normalizing shift, and ``verdict_strobe_o`` is high
  in that first cycle, so that two equal verdicts in a row can be counted. A
  clear drops the partial block, a verdict still being computed and the
  outputs.

During a cold search (``search_i`` high) the unit counts and sums in the same
way but gives no verdict. It ends a quarter at every 512 counted samples for
as long as the search runs, takes the quarter's sums through the same
normalization and CORDIC, and shifts the angle into a history of eight. Two
cycles after each quarter's angle (24 to 57 cycles after its last sample) it
updates ``search_recent_o`` with the mean of the last four angles and
``search_early_o`` with the mean of the four before them (2 pi = 2^20, each
mean rounded down). While fewer than eight quarters have been read,
``search_early_o`` holds the mean of the first four from the fourth quarter
on. ``search_valid_o`` is set from the fifth quarter on. The FCW stands at
``base_fcw`` during the search, so an angle times 2^13 is the carrier's offset
from it in FCW units. The controller clears the unit at every search start,
at the search result and on the way back to a line, so a block never mixes a
search with a line. A clear drops the reading and its history as it drops the
verdict.

=========================  =====  ===========================================
port                       width  meaning
=========================  =====  ===========================================
``sample_valid_i``         1      matched-filter output valid
``sample_i``               33     matched-filter output with its blocked tag
``run_i``                  1      count samples (``ACQ_COLD``, ``ACQ_SETTLE``,
                                  ``ACQ_TRACK``)
``search_i``               1      the samples belong to a cold search
                                  (``ACQ_COLD``)
``clear_i``                1      new line or search: drop the partial block,
                                  the verdict and the reading
``m_log2_i``               2      log2 M of the hunting carrier loop
``carrier_integrator_i``   32     carrier loop integrator, FCW units
``verdict_valid_o``        1      a verdict of a whole block on this line
                                  exists
``verdict_strobe_o``       1      first cycle of each verdict
``off_o``                  1      the latest verdict: the angle is more than
                                  ``Rs/(2M)`` from the integrator
``search_valid_o``         1      a reading of the present cold search exists
``search_recent_o``        20     mean angle of its last four quarters,
                                  2 pi = 2^20
``search_early_o``         20     mean angle of the four quarters before
                                  them, or of the first four
=========================  =====  ===========================================

The threshold lies halfway between the carrier and the nearest alias.

=====  =====================  ====================  =====================
M      threshold              alias ``Rs/M`` reads   threshold in degrees
=====  =====================  ====================  =====================
2      2,048 units (Rs/4)     4,096 units           11.25
4      1,024 units (Rs/8)     2,048 units           5.63
8      512 units (Rs/16)      1,024 units           2.81
=====  =====================  ====================  =====================

No rounding in the unit can saturate. A 16-bit sample over 64 fits 11 bits,
and a 35-bit sum over 2^19 fits 17 bits. The unit therefore has no
saturation output, and its checker asserts that the rounding flags stay low.

Noise in the block pulls the angle towards 0 by its share of the filtered
power, so an alias reads less than its full offset at low Es/N0, and so does
a residual that the integrator holds (about 22 % less at 6 dB). The spread
of the angle comes mostly from the data. On a NumPy model (roll-off 0.05 to
0.35, 200 blocks per case) the standard deviation over a block was 0.7 to 0.9
degrees for QPSK and 8PSK at 6 and 22 dB, 0.43 to 0.52 degrees for BPSK at
6 dB and under 0.1 degrees for BPSK at 22 dB. An alias Rs/8 off read 5.6
degrees at 22 dB and 4.2 to 4.5 degrees at 6 dB.

The sign holds through the path. In a run of ``bgl_demod_path`` with QPSK
bursts at 20 dB and the carrier drifting by 0.04 Rs over 36,000 symbols, the
integrator over 2^17 rose from 14 to 321 units over 34 blocks taken in
``ACQ_TRACK``, and the block angle less it had a mean of -18 units and a
standard deviation of 82.

The unit bench (``dv/tests/acq/cocotb_line_check.py``) compares the angle of
every block with a Python reference of the statistic within one phase unit
(at most 0.58 units were seen) and the verdict wherever the reference lies
more than that from the threshold. The rates below come from its runs of 300
blocks (``test_line_check_rate``, in ``make regress``) with RRC shaping at
roll-off 0.20 on both ends and the integrator equal to the residual on the
carrier or 0 on an alias.

=============  =====  ================  ==============  =============  ===========
signal         M      offset            Es/N0           off            angle, std
=============  =====  ================  ==============  =============  ===========
BPSK           4      +0.004 Rs         6 dB            0 of 300       0.46 deg
BPSK           4      +0.004 Rs         22 dB           0 of 300       0.09 deg
QPSK           4      -0.004 Rs         6 dB            0 of 300       0.78 deg
QPSK           4      -0.004 Rs         22 dB           0 of 300       0.79 deg
QPSK           8      +0.004 Rs         6 dB            0 of 300       0.76 deg
QPSK           8      +0.004 Rs         22 dB           0 of 300       0.75 deg
8PSK           8      +0.002 Rs         6 dB            0 of 300       0.76 deg
8PSK           8      +0.002 Rs         22 dB           0 of 300       0.75 deg
8PSK alias     8      +Rs/8             6 dB            299 of 300     0.71 deg
8PSK alias     8      +Rs/8             22 dB           300 of 300     0.74 deg
QPSK alias     8      -Rs/8             6 dB            295 of 300     0.77 deg
QPSK alias     8      -Rs/8             22 dB           300 of 300     0.74 deg
QPSK alias     4      +Rs/4             6 dB            300 of 300     0.65 deg
QPSK alias     4      +Rs/4             22 dB           300 of 300     0.62 deg
=============  =====  ================  ==============  =============  ===========

At M = 8 the threshold is 3.3 to 4 standard deviations of the angle of QPSK
and 8PSK, so runs of 300 blocks cannot show the rare wrong verdicts. On the
NumPy model with 4,000 blocks per case, a QPSK or 8PSK line on the carrier
read beyond 2.81 degrees in 2 to 7 blocks at roll-off 0.05, in 0 to 4 at
0.20 and in none at 0.35, at 6 and 22 dB. An alias Rs/8 off read within it in
38 to 89 blocks at 6 dB and in at most one at 22 dB. A caller that leaves a
line on one verdict at M = 8 therefore leaves a right line about once in
1,000 blocks at roll-off 0.05. The controller leaves a line that has had a
verdict on the carrier only on two off verdicts in a row.

Configuration
~~~~~~~~~~~~~

Fields of ``acq_cfg_t`` used by this unit and the store beyond the search
registers.

======================  =====  ==============================================
field                   bits   meaning
======================  =====  ==============================================
``carrier_select``      4      offset store entry, latched at search starts
                               and returns
``short_gap_ticks``     16     ages up to this resume tracking or settling
``phase_gap_ticks``     24     ages up to this keep the held timing phase
``retry_ticks``         16     retry window without frame lock
``trial_delay_ticks``   24     blockage before the first trial
``trial_period_ticks``  16     time between trial starts, longest trial
``store_update_log2``   4      U, tracking update every 2^U ticks
``store_alpha_shift``   4      frequency gain 2^-alpha
``store_beta_shift``    4      drift gain 2^-beta per update interval
``warm_window``         32     SEARCH_WINDOW, half of it limits the error bound
``store_freq_error``    16     fe, frequency error of a prediction, FCW
``store_drift_error``   16     de, drift error, FCW per tick times 2^16
======================  =====  ==============================================

All times are in ticks, because no symbol strobe reaches the controller.

Offset store
------------

``bgl_offset_store`` keeps 16 entries of ``store_entry_t`` in flops, one per
carrier, inside each path. An entry is 120 bits (valid, 20-bit timing rate,
order set, stamp, drift and FCW), so the store holds 1,920 bits, within the
4,096 bits that the layout flow accepts in flops. The controller chooses the
entry. CTRL carrier select is latched at each cold search start (restart,
enable, trial, failed warm search) and at each prediction request of a return
or a carrier change.

Frequencies are in FCW units and the drift is FCW per tick times 2^16. The
total frequency is the FCW that the loop integrator is relative to plus the
integrator, so a step still waiting for its symbol is not counted twice. The
controller registers it every cycle for the store.

Trust
~~~~~

The store learns only from a lock it can trust. A bad return (a lock on the
wrong line, a lock on noise at a tunnel mouth, a loop whose lock keeps
dropping) must never write an entry, because the next return would land far
from the line.

- Trust opens with a confirm. Frame sync pulses ``fs_acq_confirm_o`` when it
  accepts a UW (the first after hunting, or one with zero rotation at its
  expected position) followed by a valid header. The controller passes it on
  as ``acq_store_confirm`` only in ``ACQ_WARM``, ``ACQ_SETTLE`` and
  ``ACQ_TRACK``, only while CTRL carrier select equals the latched entry, and
  not in a cycle in which it leaves the line. The frequency does not depend
  on the M-fold rotation, so any accepted UW will do.
- Trust is withdrawn until the next confirm by a restart pulse of the
  controller (``acq_store_restart``), by CTRL carrier select differing from
  the latched entry, by a new entry index, and by either loop leaving its
  lock or its tracking gear (timing gear and lock, carrier gear and lock,
  each pair sampled every cycle).
- The controller pulses ``acq_store_restart`` with every action except
  waiting, entering ``ACQ_TRACK``, a found warm line that keeps the hunting M
  (Seed form and hunting order), entering a blockage
  (unless CTRL carrier select moved in the same cycle) and resuming from it:
  every search start, retry, reseed, prediction request, carrier change,
  lock loss, abandoned trial and disable.
- The entry is learned while trusted, while the controller reports tracking
  (``acq_store_track``, ``ACQ_TRACK`` with no action) and while both loops
  hold their locks in their tracking gears. The store registers this as
  ``trust_q``.

A gap that resumes keeps trust. Both loops are held through it, so the
integrator leaves the gap as it entered, and a false blockage at low Es/N0
would otherwise cost the learning up to a burst each time. Learning itself
stops at the blockage because ``acq_store_track`` falls, and the next write
is a re-anchor a whole interval after the resume. The lock detectors also
keep their state through the gap, so a return onto noise is caught by a lock
falling before that write. A gap that does not resume ends with a
prediction request, which withdraws trust.

Writes
~~~~~~

The tracking interval counts ticks from the rise of ``trust_q`` and restarts
whenever it falls. Every 2^U ticks of unbroken trust the entry is written, so
a write always covers a whole interval of trust. The measured total frequency
f_m, the timing rate and the modulation of the last confirm are taken in the
cycle of the tick that ends the interval, and the stamp is taken in the next
cycle, where the tick count already holds that tick. Ticks that come before
the write lands change none of them.

The ending tick belongs to its interval. ``update_due`` needs trust both in
``trust_q`` (the cycle before the tick) and in ``trust_now`` (the tick's own
cycle), so a lock that falls, a gear drop or a restart in the cycle of the
tick drops the write, and ``trust_q`` falls in the next cycle, which makes the
next write a re-anchor. A withdrawal one cycle later leaves the write to land.

- The first write after trust opens re-anchors the entry: fcw = f_m, the
  drift is kept (0 if the entry was invalid), stamp = tick count, valid = 1.
  The residual built up over a gap is therefore never taken as one interval.
  The same applies after a register write of the learned entry while trusted
  and after a dropped update, and to any write of an invalid entry.
- Every later write is an alpha-beta step:

  - f_p = fcw + (drift * 2^U) >>> 16
  - r = f_m - f_p (33 bits)
  - fcw <= f_p + (r >>> alpha)
  - drift <= drift + ((r << 16) >>> (beta + U)), saturated to 32 bits

- The first two steps after a re-anchor write fcw as above and keep the
  drift (``drift_hold_q``), so they never saturate (see Drift across
  returns).
- Both kinds write rate = the tracked timing rate at the tick and stamp = the
  count of the tick, add the modulation of the last confirm to the order set
  (``mod_set_t``), and clear stale.
- A confirm adds the header's modulation to the order set of the entry, valid
  or not, and writes nothing else. The reserved code counts as 8PSK.

The order set only grows, so a re-anchor keeps it, until software writes INFO.

Every shift is arithmetic, so the updates round toward minus infinity. A step
whose drift saturates, either at the clamp of its term or at the 32-bit sum,
pulses ``saturate_o[0]`` in the cycle after its write, and the path counts it
with the other saturation flags (bit 36 of the mask). A re-anchor never
saturates. The update runs through five stages (read, prediction, residual,
new frequency and drift term, new drift) with at most one 32-bit add and a
shift in each, and the entry is written five cycles after the tick. Only one
update is in flight, and the next can start six cycles after the last, so an
interval of 2^U ticks that spans fewer than six cycles can fall due while one
runs. It is then skipped (``update_skipped_q``), and the write after it
re-anchors, because a step would take two intervals as one. The
specification's tick of 400 cycles never comes near that, and only
``store_skipped_interval`` makes an interval that short. A write that is
already in flight when trust falls still lands, because its interval was
whole, and the next write is a re-anchor.

The timing rate is learned under the same rule. The controller loads the
entry's rate into the timing tracker with every warm search start, which
covers every long-gap return and every carrier change onto a stored carrier.

Carrier change
~~~~~~~~~~~~~~

A change of CTRL carrier select in ``ACQ_COLD``, ``ACQ_WARM``,
``ACQ_SETTLE`` or ``ACQ_TRACK`` takes the return path at once. The
controller pulses restart, holds both loops in ``ACQ_BLOCKED`` (with no
blockage event and a gap of zero ticks), and on the next cycle requests the
prediction for the new selection, latching it as the entry. A hit starts a
warm search with the entry's rate and a miss a cold search. A blocked tag
takes priority, and the return after the blockage latches the new selection.
Because the entry index only moves at a prediction request or a cold search
start, both of which withdraw trust, no write can carry one carrier's
measurement into another carrier's entry. A change back during the
prediction wait runs the return path once more for the entry selected then.

Gains, interval and stale limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We set the reset values so that the learned drift's error times the longest
gap stays well inside the warm search window. The measurement noise is that
of the carrier loop integrator in the tracking gear at the design point of
the carrier notes (QPSK at Es/N0 10 dB, detector variance 0.0524 rad^2,
S = 0.974). Its standard deviation follows from the impulse response of the
loop equations, and its autocorrelation from the same response is 0.32 at
64 symbols, -0.21 at 256 and within 0.03 of zero from 512 symbols on. One
tick is one symbol at 1 Msym/s, so an interval of 1,024 ticks gives nearly
independent measurements at every symbol rate. The errors below are the
steady-state ones of an alpha-beta filter on white measurement noise, and the prediction
error adds the frequency and drift terms linearly.

=====================================  ==============================
quantity                               value
=====================================  ==============================
measurement noise, 1 sigma             1.29e-4 rad per symbol,
                                       22,100 FCW
update interval U                      10 (1,024 ticks)
alpha shift, beta shift                1 and 7 (gains 1/2 and 1/128)
frequency error, 1 sigma               12,800 FCW
drift error, 1 sigma                   0.195 FCW per tick
learning time constant                 64 intervals (65 ms)
longest gap                            2,000,000 ticks (2 s)
wait for trust after a return          35,000 ticks (the longest bursts
                                       at 1 Msym/s)
warm search window (reset value)       +-8,388,608 FCW (Rs/128)
STORE_ERROR (reset value, 3 sigma)     fe = 38,400 FCW, de = 38,339 /
                                       2^16 = 0.585 FCW per tick
stale age at the reset values          7,104,028 ticks (7.1 s)
bound after the longest gap            1,208,413 FCW
bound after two 1.5 s gaps             1,805,120 FCW (20 ms apart, age
                                       3,020,000 ticks)
=====================================  ==============================

The prediction's error bound is fe + de * age, and the entry is stale from
the age at which the bound reaches half the window. The reset value of
STORE_ERROR takes both errors at 3 sigma, because a bound below the true
error sends a return into a warm search that misses the line, and a bound
above it only sends a return cold a little early. de is rounded up to the
next 2^-16 FCW per tick. A 2 s gap then ends warm with the bound at 29 % of
half the window, and two 1.5 s tunnels 20 ms apart, with no trusted write in
between (the wait for trust is 35 ms), end warm at 43 %. The entry is stale
after 7.1 s, where the 3-sigma error reaches half the window, so the limit
follows the error rather than the longest gap.

The store bench checks these bounds (``store_error_bound``). At the top level
the target ``trust_two_tunnels_unwritten`` (two 1.5 s gaps, the second 1,500
symbols after the first return, before any write) returned warm both times on
``53806bf``, with the entry unwritten between them and both locks 200 symbols
after each return. It was run once in the single-path build, and the
diversity variant was not run.

The learning time constant is the slow pole of the filter,
1 / (1 - 0.984) intervals, so the drift is learned within about 0.2 s of
trusted tracking. These figures are computed.

Drift across returns
~~~~~~~~~~~~~~~~~~~~

Every return re-anchors fcw to one raw sample of the integrator, and at
1 Msym/s the traffic between two returns often holds only a re-anchor and
two steps. The residual of the first step is the difference of two raw
samples (sqrt(2) sigma) and that of the second is taken against their mean
(sqrt(1.5) sigma), while a drift error of 1 FCW per tick adds only 1,024 FCW
to either. The drift gain then moves the drift by about 0.3 FCW per tick per
step of pure noise, and the filter has no later steps to average it out
before the next re-anchor, so the drift walks from return to return. The two
steps after a re-anchor therefore keep the drift. From the third step on the
frequency estimate is within 12 % of its steady-state variance.

We found this in the diversity stress run (``reacq_div-qpsk_r020_1m_s1_stress``
on acc051f), where path 1 stored 10.88 FCW per tick before the 2 s gap
against the channel's 12 (bound 1.05). A trace of every store write
(``test_store_trace``) showed each sample taken in trust with both loops
settled, 27,000 to 29,000 FCW of integrator noise per sample on the two
paths, and measured frequencies that follow the channel (a fit over the 237
writes before the first gap gives 11.99 FCW per tick on path 1 and 12.03 on
path 0). Path 1 had learned 11.39 before the first gap, and the first step
after the 1 s return alone, with a residual of -77,500 FCW, moved it by -0.59
FCW per tick. With the hold (RTL of 7f59073) the same run kept 11.71 on path
0 and 11.39 on path 1 through every gap, path 1's prediction at the 2 s
return was 1.16e-3 Rs off instead of 2.10e-3, and every return locked within
199.75 symbols. About 0.29 FCW per tick of path 1's remaining error is what
the 237 writes leave of the learning from zero drift, and the rest is noise.
The store bench checks the rule (``store_drift_hold``).

The hold does not bound the walk. A stretch of three to about 60 writes
between returns still ends with drift steps that the filter has not
averaged. On an uncommitted NumPy model of the filter (28,000 FCW of noise
per sample, 237 steps of learning from zero drift, then ten stretches,
20,000 trials per row) the share of paths whose drift left the stress bound
before some gap was:

============================  ==============  ===========
steps per stretch             without hold    with hold
============================  ==============  ===========
2                             64 %            0.07 %
3                             70 %            32 %
4                             71 %            43 %
8                             67 %            43 %
16                            48 %            24 %
64                            1.1 %           0.4 %
============================  ==============  ===========

A drift step from the residual over the gap itself, with a gain set by the
gap's age, would pull the drift back at every long return, and it is not
built.

Register access and conflicts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software reads and writes the entries through the window of each path (word 0
FCW, 1 DRIFT, 2 STAMP, 3 INFO). The read data is registered and belongs to the
read address of the cycle before. A write to FCW or DRIFT replaces the strobed
bytes, stamps the entry with the present tick count and clears stale. A write
to INFO with byte 0 strobed sets valid and the order set from bits 0 and 3:1
(BPSK, QPSK and 8PSK from bit 1 up), and leaves the stamp and stale as they
are. Writes to STAMP are ignored.

A register write to FCW, DRIFT or INFO of an entry wins over a hardware write
of the same entry in the same cycle, and the whole hardware write of that cycle
is dropped. A register write to the entry of an update in flight, from the
cycle of its read to the cycle of its write, also drops that update, because
the update was computed from the old contents. The next write, 2^U ticks
later, is a re-anchor. Writes to different entries in one cycle all apply.

Stale entries and prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The error bound at age a is fe + ((de * a) >> 16), unsigned, with fe and de
from STORE_ERROR. The stale age is the first age at which it reaches H =
SEARCH_WINDOW >> 1:

- 0 when fe >= H.
- ceil((H - fe) * 2^16 / de) otherwise, saturated at 2^32 - 1 (the stale age
  of de = 0).

The store computes it in ``bgl_store_limit`` as floor(((H - fe) << 16 + de -
1) / de), where the low 16 bits of (H - fe) << 16 are zero, so the addition
is a concatenation. A shift-subtract divider (``bgl_seq_divider``, 48 steps,
one 17-bit subtract per cycle) runs whenever SEARCH_WINDOW or STORE_ERROR
differs from the operands of its last run, and the old stale age holds until
the run ends, so a write applies within two runs (101 cycles). The run also
holds fe and de beside the stale age, and each prediction takes those, so its
bound and its hit always come from one set of operands. The first stale age
is ready 50 cycles after reset, and a prediction requested before then waits
for it.

Each entry compares its age (tick count minus stamp, modulo 2^32) with the
stale age every cycle, and the entry turns stale one cycle after the age
reaches it. Stale is sticky until the entry is written again, so an old
entry never looks fresh when the 32-bit difference wraps (design review R16).
The stale age saturates at 2^32 - 1, so even a bound that never reaches H
makes the entry stale before its age wraps. INFO bit 8 shows the stale flag.

A prediction request (``acq_store_predict``) reads the entry and its age, then
saturates the age at the stale age (a stale entry takes the stale age as its
age). The products drift * age and de * age are built side by side by shift
and add, one age bit per cycle for 32 cycles, each with one add per cycle.
``fcw + ((drift * age) >>> 16)`` is added modulo 2^32 as the NCO wraps, and
the bound cannot overflow, because at an age up to the stale age it is at
most the larger of H and fe. Done comes 35 cycles after the request with
hit = valid and not stale, the predicted FCW, the order set, the error
bound and the stored timing rate, and these hold until the next done. A new
request abandons one in progress.

Warm reacquisition
------------------

On a return that does not resume, the controller requests the prediction for
the newly latched entry and waits in ``ACQ_BLOCKED`` for it. A hit starts the
warm search:

- The derotator FCW is loaded with the prediction and the carrier loop is
  re-seeded in the warm form, which clears its integrator and bounds the
  seed's rate by the prediction's error bound.
- The search examines only the bins of ``SEARCH.warm_window`` around it (the
  mean is still taken over all +-8M bins).
- The search, the carrier seed, the hunting loop and its lock detector use
  the entry's order set until the search result (Seed form and hunting order).
- Timing restarts its window, and frame sync goes back to hunting.

After a gap past ``phase_gap_ticks`` the timing window restarts with no prior,
so the symbols run at the timing phase held over the gap, which may be up to
half a symbol off, until the first estimate of the new window. The carrier is
therefore held (``acq_crec_hold_o``) from the warm start for 320 sample valids
at the derotator input, which is 80 symbols. It was meant to cover the 64
symbols of the first estimate, its 34 cycles of latency, the slew of at most
two samples and the interpolator, but it ends a little early (see Not built and
known weaknesses). Carrier recovery's seed, armed by the reseed, then takes its
two blocks from the first symbols after the hold. Any action other than a warm
result, a lock change or a retry ends the wait with its own hold value. A warm
start within ``phase_gap_ticks`` keeps the held phase and seeds at once.

After a warm start the seed's rate is clamped to the prediction's error bound,
so the loop starts at the prediction (carrier notes, Cold and warm seed). The
clamp is there because of the 10 ms return of the QPSK runs at 100 Msym/s,
traced with ``test_reacquisition_trace`` in ``dv/tests/reacq/test_reacq.py``,
which logs the path's internal signals per cycle from the end of the gap and
requires both locks within 256 symbols (recorded in commit ``bcb883d``).
Without the clamp, at roll-off 0.05, 0.20 and 0.35, the seed took the rate of
its two 16-symbol blocks, 3.6e-3 to 4.2e-3 Rs, into the integrator on
predictions within 2.1e-5 Rs, and the acquisition gear needed until 368.75 to
464.75 symbols after the return to pull the loop back. The seed wait's early
end (Not built and known weaknesses) left three symbols of the first block at
the held timing, which turned that block's angle by 3 degrees against the 20
degrees between the two blocks. Path 0 of the diversity build at the 100 ms
return of ``qpsk_r020_100m_s1`` missed in the same way (a block rate of 4.1e-3
Rs on a prediction 4.8e-5 Rs off, both locks after 277.75 symbols). The clamp
leaves the rate within the bound, 3.6e-5 Rs for a fresh entry at the reset
STORE_ERROR, and the four single-path runs were run again with it (README,
Measured results). ``warm_seed_rate`` in the carrier bench checks that a warm
seed leaves the integrator within one loop step of zero.

The wait also serves the diversity build under the stress drift. In ``trust_two_long_gaps_stress_staggered`` (2 s gaps, 1 Msym/s) the
seeds taken without it left FCW plus integrator between -4.6e6 and +8.1e6 FCW
from the carrier 125 to 175 symbols after the return, and path 1 locked 412.75
symbols after the second return. With a hold of the same length the two paths
locked after 183.75 and 182.75 symbols at the first return and 179.75 and
180.75 at the second, and ``reacq_div-qpsk_r020_1m_s1_stress`` locked within
179 to 185 symbols at its four returns (recorded in commit ``f915f7f``).
Those runs were made on a build whose
hold ended on a slightly different set of actions (none of which occurred in
them), not on this tree.

The wait is there for the first burst after a long gap. With the seed taken
at the held timing, the ISI of a timing error of 0.19 symbol at roll-off 0.20
brings 8PSK at 14 dB down to about 9 dB of signal to noise and ISI by our
estimate, where the eighth-power averages of two 16-symbol blocks carry
little phase, so the seed's rate can miss by more than the loop pulls in. The
decision-directed loop does not pull a large rate error in at M = 8, least of
all in its tracking gear, which takes over at the first lock. In
``top::8psk_r020_1m_s1`` and ``top::8psk_r020_100m_s1`` (``make
reacquisition``) the bench drew a timing step of 0.807 symbol at the 1 s
return. There the phase walked from the seed on through the whole first burst,
so the rotation applied at its unique word no longer held in the payload and
the next unique word slipped the burst, which was then erased whole.

The table gives single-path runs of ``make reacquisition`` (seed 1) on RTL
with the seed wait but without the two-window blockage entry and the
magnitude timing envelope (recorded in commit ``24b68f6``). Runs with all
three are given in the README (Measured results).

.. list-table:: Symbols from the return to both locks with the seed wait, ``make reacquisition``
   :header-rows: 1

   * - Run
     - 10 ms
     - 100 ms
     - 1 s
     - 2 s
     - First whole burst after each return
   * - ``reacq-8psk_r020_1m_s1``
     - 213
     - 180
     - 180
     - 180
     - clean at all four
   * - ``reacq-8psk_r020_100m_s1``
     - 194
     - 194
     - 226
     - 185 (cold)
     - clean at the warm returns, not delivered after the cold one
   * - ``reacq-bpsk_r020_1m_s1``
     - 200
     - 179
     - 182
     - 184
     - clean at all four
   * - ``reacq-qpsk_r020_1m_s1``
     - 180
     - 178
     - 179
     - 179
     - clean at all four
   * - ``reacq-qpsk_r035_1m_s1``
     - 180
     - 179
     - 178
     - 179
     - clean at all four
   * - ``reacq-qpsk_r020_1m_s1_stress``
     - 179
     - 182
     - 176
     - 181
     - clean at all four
   * - ``reacq-qpsk_r010_100m_s1``
     - 195
     - 227
     - 195
     - 284 (cold)
     - clean at the warm returns, not delivered after the cold one
   * - ``reacq-qpsk_r005_100m_s1``
     - 185 (cold)
     - 185 (cold)
     - 185 (cold)
     - 757 (cold)
     - none clean, the store held no entry

The 2 s returns at 100 Msym/s are cold because the entry is not written again
in the traffic between the gaps. A cold search holds the carrier loop without
a reseed, and its lock detector keeps the lock from before the gap until the
line is found, so the lock figure of a cold return may be the timing's alone.
We logged the 2 s return of ``reacq-qpsk_r010_100m_s1`` once with its
internal signals. There the carrier lock stayed high through the cold search,
the carrier locked about 1,150 symbols after the cold line was found and then
left and regained lock several times. The unique word of frame 134 passed
before that lock and was not found. The first one found, that of frame 135,
had a rotation of 7 pi/4 in QPSK traffic and its header failed. Frame sync
therefore sent nothing for either frame. This was not traced further.

A warm line moves the FCW by its offset and sends the compensating step to the
loop, so the total frequency and the seed stay valid. The loops usually lock on
the prediction before the search is done, so each asks for its tracking gear on
its own lock already in ``ACQ_WARM`` (a lock from before the restart or reseed
does not count). The carrier loop takes the gear asked for only at its next
settled window (Carrier recovery, Gear change), so a lock entered while the
acquisition gear still pulls the loop in from a prediction 1e-3 Rs or more
off does not stop the pull-in. The acquisition gear is meant for acquisition only, because a
correction left at acquisition strength after lock causes decision errors in
the traffic that follows the return. A miss (invalid or stale entry) starts a
cold search at once, and a warm search that finds no line
above its threshold in the window, which is the outcome of a return outside
the stored window, falls back to a cold search with ``warm_fail``.

The FCW stays at the prediction until the warm result, so the loop integrator
is the loop's distance from it. While the integrator lies outside
``SEARCH.warm_window`` (limited to Rs/8, the edges counted inside), the
controller raises ``acq_crec_lock_clear_o`` and the carrier lock detector is
held clear. The search cannot take a line out there, so a lock on it would be
dropped with the failed search, and the loop keeps its acquisition gear
meanwhile. The timing lock is not affected.

The clear is there because of ``top::return_outside_window``, whose carrier
comes back three windows (0.0234 Rs) from the prediction, with the 16-frame
search of the reset value. That offset turns the fourth power by 1.5 cycles
per 16-symbol seed block, on the edge of the seed's range, so the seed's rate
is a matter of noise. Without the clear, the acquisition gear had pulled the
loop to 0.0035 Rs from the carrier by 1,039 symbols after the return, still
slipping, when one 32-symbol window reached 0.32 against the threshold of
0.25. The carrier took its tracking gear, which stopped the pull-in 0.0031 Rs
off, and the windows that followed never gave eight in a row below the
threshold. The false lock held until the search failed 1,239 symbols after
the return, and through the cold search (recorded in commit ``6db92a4``).
With the clear the same run shows no carrier lock until the cold line is
found.

Warm lock wait
~~~~~~~~~~~~~~

A warm search accepts the largest window bin above its threshold, so with the
carrier outside the window it can take a noise bin for the line. The
compensated step then leaves the loop where it was, at the failed
prediction, and only the line timer would end that, after 512 symbols.

We traced ``top::cold_after_warm_fail_one_frame`` (QPSK at 8.5 dB, the
carrier 0.05 Rs from the prediction, one-frame searches). The warm search
took a noise bin 318 symbols after the return, and the path settled on it.
On the RTL before the wait, both locks rose 816 symbols after the return with
the loop 0.049 Rs from the carrier, after one lock window passed the threshold
by chance, and the lock held for 256 symbols.

After a warm line the path therefore waits at most 1,024 sample valids at the
derotator input (256 symbols) in ``ACQ_SETTLE`` for both locks. When they do
not come, it starts a cold search from ``base_fcw`` with ``warm_fail``, as if
the warm search had found nothing. Every other action ends the wait, the move
to ``ACQ_TRACK`` included, and so does frame lock, which shows the line. A
true line gives both locks within the wait, which equals the 256-symbol
budget of a return. The loops usually lock on the prediction before the
result, and the reseed of a line found with another M needs 24 symbols of
pipeline, two seed blocks of at most 32 symbols and a lock window of 32
symbols times ``lock_enter`` (120 symbols with ``lock_enter`` 1). The timing
window restarts at the warm start, and the result comes 250 symbols or more
after it, so the timing lock is normally in by then.

In the traced case the wait ran out 575 symbols after the return, before the
chance lock, and both locks came 356 symbols after the cold search started
(RTL of ``42543be``). A wait of 512 symbols would have ended 14 symbols after
that lock. The wait cannot catch a chance lock that comes inside it, and a
lock once taken in ``ACQ_TRACK`` is left to the line timer. Such
locks are the open fault of the lock detector's entry (Not built and known
weaknesses). A gap that resumes also ends the wait, so a path blocked
briefly while it settles on a noise bin is left to the line timer.

Seed form and hunting order
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every reseed carries its form on ``acq_crec_seed_warm_o`` and a rate bound on
``acq_crec_rate_bound_o``. Both change only with ``acq_crec_reseed_o`` and hold
until the next one.

=============================  =========  ==================  ===============
reseed                         form       rate bound          FCW move
=============================  =========  ==================  ===============
warm start                     warm (1)   the store's bound   to the prediction
warm line, another M found     warm (1)   kept                to the line
cold line, also after a        cold (0)   0                   to the line
failed warm search
M = 8 retry                    cold (0)   0                   to the other line
=============================  =========  ==================  ===============

A warm line found with the hunting M is not a reseed. It moves the FCW and
sends the compensating step, because its search was started from the
prediction that seeded the running loop. A cold line is never compensated. The
loop ran on the failed prediction or on nothing, so the cold result is loaded
with the integrator cleared and the seed run in its cold form, whose rate is
the best estimate there is after a cold search. The move to ``base_fcw`` at
the fallback still sends its step to the held loop, and the reseed of the
cold line then clears it. The retry keeps the cold form, because the other
line is as uncertain as the one it replaces, and a step of Rs/M would keep
the loop on the wrong line.

The warm search takes the order set that the entry's trusted headers carried
(``store_acq_orders_i``). The single stored order on ``store_acq_order_i`` is
not used.

- With 8PSK in the set, ``acq_search_alternate_o`` is raised with the start,
  ``acq_search_m_log2_o`` is 3, and the search runs M = 4 and M = 8 on
  alternate frames. The seed, the hunting loop and the lock detector run at
  M = 8 (``acq_crec_m_hunt_o``).
- Otherwise the search and the hunting loop take the highest order of the set
  (M = 4 for QPSK, M = 2 for BPSK) and ``acq_search_alternate_o`` is low. An
  entry with an empty set takes M_acq.

With the result the hunting M becomes the M of the frames that held the line
(``search_m_log2_i``), for cold and warm lines alike, until frame sync's
first header gives the modulation. A warm line found with another M than the
hunting one (M = 4 after hunting at 8) re-seeds the carrier in the warm form
at the new M, moves the FCW to the line with no step, and sends frame sync
back to hunting. We re-seed because the loop cannot keep its state across the
change of M. A seed at M = 8 knows the phase only modulo pi/4, so half the
time the loop sits at pi/4 from the QPSK grid, which is the unstable point of
the M = 4 detector and reads as the worst lock metric. Moreover the eighth
power of BPSK or QPSK at their lowest Es/N0 carries little phase, so the
seed taken at M = 8 is poor to begin with. When frame sync has already locked,
its header has given the modulation and the hunting M no longer drives the
loop, so the M changes with no reseed and the result is a step as usual.

After a return whose entry's set holds 8PSK, successive cold searches take
M_acq and M = 8 in turn: the fallback after a failed warm search, the search
of a return whose entry is stale, repeated searches that find no line,
searches after a line timer or retry window runs out, and trials. The alternation is set or
cleared at every prediction (a return or a carrier change) from the set of
that entry, and cleared by a restart, an enable and a disable. Frame lock
does not end it, because the modulation may change with every burst. The
hunting M of a cold search is its own M.

The turn begins with M = 8 when the last header that the path passed to the
store as a confirm carried 8PSK (or the reserved code) and was confirmed on
the entry of the return, and with M_acq otherwise. A restart, an enable and a
disable forget that header. Only the first cold search meets the cold budget
of 2,048 symbols. A search of 16 frames gives its result 1,210 to 1,273
symbols after its start (Search latency), so a second one ends past the
budget whatever its M. Halving the frames of each search to fit two into the
budget would raise the false alarms at the threshold of 2.0. Taking the
searched bins of noise as independent sums of exponential draws, a bin passes
with probability 6.6e-4 after 16 frames and 1.0e-2 after eight, which over
the 65 bins of M = 4 gives 4 % and 48 % of searches with a false line (the
model of Detection and interpolation measured about 1 % for 16 frames). We
therefore order the two searches instead. The modulation at the return is
not known, but the last accepted header is the best guess there is. A QPSK or
BPSK return after an 8PSK header therefore still misses the cold budget,
which the set alone could not avoid either when it holds both kinds.

In ``top::return_8psk_mod8_line`` on the RTL of ``42543be``, with M = 8
first, the cold search found the line 3,560 symbols after the return and both
locks came at 3,660.5 symbols, 1,321 symbols after the cold search started.
With M = 4 first, a traced run of the same case on another branch locked
2,537 symbols after the first cold search started (recorded in commit
``4c4f940``).

``top::psk8_return_after_8psk_header`` returns 8PSK at 14 dB and 1 Msym/s after
an 8PSK header, the carrier three window half-widths from the prediction. On
the RTL of ``b2342d1`` its first cold search took M = 8 and found the line,
and both locks came 1,320 symbols after that search started (1,320 and 1,352
on the two paths of the diversity build).

Gap limits
~~~~~~~~~~

``short_gap_ticks`` and ``phase_gap_ticks`` are compared with the age, the
number of ticks since the last cycle in which both loops held lock in their
tracking gears, and not with the length of the latest blockage. A cycle
counts when the path is not blocked, is in ``ACQ_WARM``, ``ACQ_SETTLE`` or
``ACQ_TRACK``, and both locks (the carrier lock only once seen low after a
reseed, the timing lock only once seen low after a restart) and both
tracking gears are up. A trial does not count, because the path is blocked
through it. The age saturates at 2^24 - 1 ticks and starts saturated at
reset, so a path that has never held both locks in its tracking gears has no
short gap. A carrier change still counts as a gap of no ticks and sets the
age to zero.

- A blockage that comes before the relock of an earlier gap therefore adds to
  that gap. A 20 us blockage 40 symbols after a 500 ms return finds the
  path in ``ACQ_WARM`` with an age of half a second. It takes the prediction,
  and its warm start has no timing prior and runs the seed wait.
- A path that resumes with an age past ``phase_gap_ticks`` but within
  ``short_gap_ticks`` (a 60 us gap at 100 Msym/s and 50 ppm with the reset
  values) keeps its FCW, its carrier loop and its carrier gear, and restarts
  the timing window with no prior and no rate load, in the acquisition gear.
  It enters ``ACQ_SETTLE`` even when it was tracking, and reaches
  ``ACQ_TRACK`` when both loops lock again. A second short blockage before
  that lock restarts the window again.
- A path that has not held both locks in its tracking gears within
  ``short_gap_ticks`` before the return, such as one settling after its first
  cold line with the carrier not yet locked, takes the prediction after any
  gap.

Warm search with M = 8
~~~~~~~~~~~~~~~~~~~~~~

A warm search with M = 8 accumulates at least eight frames, also when
``search_frames`` holds fewer. In one frame the bin of an eighth-power line of
8PSK at Es/N0 14 dB reads a median of 3.7 times the spectrum mean, and each bin
spreads as a single exponential draw. The nine bins of the reset window then
often hold a noise bin above the line, or the line stays below the threshold
of 2.0. On the NumPy model of the search (1,000 trials per row, roll-off 0.20,
the prediction off by up to 1e-3 Rs) the outcomes were:

======  ==========  =========  =============  ===============================
frames  line found  other bin  nothing found  a bin accepted with the carrier
                                              three windows off
======  ==========  =========  =============  ===============================
1       70.8 %      23.9 %     5.3 %          66.3 %
2       85.9 %      9.4 %      4.7 %          51.7 %
4       94.8 %      3.0 %      2.2 %          25.0 %
8       98.6 %      0.5 %      0.9 %          5.2 %
16      99.5 %      0.0 %      0.5 %          0.1 %
======  ==========  =========  =============  ===============================

The test ``warm_return_8psk_s<seed>`` (``dv/tests/reacq/test_warm_return.py``)
runs the whole block on 8PSK at Es/N0 14 dB, roll-off 0.20, 100 Msym/s and
50 ppm clock offset. After the BPSK and QPSK warm-up of the cold acquisition
and 1,200 symbols of 8PSK, it makes four 10 ms gaps that leave the noise, each
followed by about 2,500 symbols of traffic. At the end of each gap software
writes the entry with the channel's carrier plus an error drawn over +-1e-3 Rs,
SEARCH holds one frame and a threshold of 2.0, and the bench moves the timing
phase by a random fraction of a symbol. Seeds 1 to 24 give 96 returns. The
table compares a one-frame search with the eight-frame rule on them (recorded
in commit ``ea9fc18``).

=====================================  ===========  ============
outcome of the 96 returns              one frame    eight frames
=====================================  ===========  ============
warm search on the line                60           96
warm search on another window bin      27           0
nothing found, then a cold search      9            0
search result, symbols after return    282 to 369   753 to 817
both locks within 256 symbols          86           86
first whole burst decoded clean        84           92
slips counted                          3            1
=====================================  ===========  ============

A bin other than the line moves the FCW by up to 4.6 bins (9.0e-3 Rs), and the
compensating step keeps the total frequency, so those returns lost no burst.
A warm search that found nothing started a cold search with M_acq = 4, and the
fourth power of 8PSK holds no line. In the traced return the cold search took
a false line 0.086 Rs off, and the path settled with timing lock only until
the next gap, so every burst in between was lost.

The cost of the longer search is time. Its result comes 753 to 817 symbols
after the return, against 282 to 369 with one frame, so ``ACQ_TRACK`` and the learning of
the store start about 450 symbols later, and the FCW step of the result falls
in the first whole burst after the return. The loops do not wait for the
result, because they lock on the prediction. The reacquisition bench counts
the acquisitions 1,300 symbols after the return, so that the result of an
alternating search (below) is in. The returns that still fail with eight
frames are those of the carrier seed (see Not built and known weaknesses).

Warm search with M = 4
~~~~~~~~~~~~~~~~~~~~~~

A warm search with M = 4 accumulates at least two frames, also when
``search_frames`` holds one. We traced path 1 of ``reacq_div-qpsk_r020_100m_s1``
at its 10 ms return (``test_reacquisition_trace`` with the search's frames,
window, peak, mean and ratio added to its signals, RTL of ``acc051f``). The
search was started 37 samples after the path's own blocked tag fell and 2
samples after path 0's search, since the table blocks both paths at the same
symbol. It ran with M = 4 and one frame, the window of +-2 bins centred on the
prediction (2.4e-6 Rs from the carrier), and its gain block and frame wholly
after the return. The
line was the peak, at bin 0, but it read only 1.96 times the spectrum mean
against the threshold of 2.0, so the search failed and a cold search followed.
Path 0 read 12.3 on the same symbols, and a float analysis of path 1's
matched-filter output gave 1.7 to 11.5 on frames 128 samples apart. The miss is
the spread of one frame's fourth-power line under the path's own noise, not an
error of the window or the timing. The roll-offs 0.05 and 0.10 share the noise
and missed in the same return.

We checked the counts on a NumPy sketch of the search, with the channel model,
a float matched filter and the normalizer and limiter approximated (QPSK at
8.5 dB, roll-off 0.20, about 1,200 frames per row). One frame left the line
under 2.0 in 0.6 % of the frames (1.5 % at roll-off 0.05 and 0.5 % at 0.20 in a
second draw), and two frames in none. A noise bin of the window passed the
threshold with the line 0.05 Rs away in 51 % of single frames and 37 % of
two-frame searches. BPSK
with M = 2 at 6 dB read a median of 21 times the mean in one frame and missed
in none, so M = 2 keeps the configured count. The second frame delays the
search result by 64 symbols. The loops do not wait for it. The unit test
``search_warm_second_frame`` feeds a search configured for one frame a noise
frame and then the line, and finds the line only with the second frame. It
failed on ``acc051f`` (nothing found) and passed on ``23479ef`` (0.11 bin off),
where the M = 4 search of ``search_not_alternating`` takes two frames too and
the search and controller tests of ``dv/tests/acq`` all passed, the listed
``search_8psk_6db`` aside.

With two frames the traced return read 6.0 times the mean, and path 1 locked
233.5 symbols after it, warm. ``reacq_div-qpsk_r020_100m_s1``,
``reacq_div-qpsk_r010_100m_s1`` and ``reacq_div-qpsk_r005_100m_s1`` (``make
reacquisition``, RTL of ``23479ef``) then locked both paths within 233.5
symbols at every return, every return warm and every first whole burst clean,
frame 125 included. The single-path ``reacq-qpsk_r020_100m_s1`` locked within
210.75 symbols on the same RTL, every return warm and clean.

Alternating warm search
~~~~~~~~~~~~~~~~~~~~~~~

The modulation at a return is not known. When the entry's order set holds
8PSK, the controller starts the warm search with ``acq_search_alternate_i``
set, and the search runs M = 4 and M = 8 on alternate frames with separate
accumulations (see Frames and marks and Bin mapping and accumulation). Each
peak is tested against the mean of its own spectrum, and the larger ratio wins
when both pass. The fourth power holds no line for 8PSK, and the eighth power
of QPSK at 8.5 dB or BPSK at 6 dB is far too weak to be found, so normally one
of the two holds the line and the other only noise.

M = 8 keeps the eight frames of the rule above. One frame of the fourth power
of QPSK at 8.5 dB or BPSK at 6 dB already gives a strong line, but one frame is
too few for the other case. On 8PSK the M = 4 accumulation holds only noise,
and the largest of its window bins in one frame is a single exponential draw,
which beat the eight-frame eighth-power line in about one search in eight. We
therefore give M = 4 at least four frames.

The outcomes below come from a NumPy model of the search chain, which is not
committed (recorded in commit ``762f084``). It has the design's
normalization, squaring drops and limiter, the 256-point FFT and the two
accumulations, and runs 1,000 trials per row at roll-off 0.20, with the
prediction off by up to 1e-3 Rs, the reset window, a threshold of 2.0 and
eight M = 8 frames.

=========  =============  ==============  ===============  ===========
M = 4      8PSK 14 dB     8PSK 14 dB      QPSK 8.5 dB      BPSK 6 dB
frames     line, M = 8    M = 4 taken     line, M = 4      line, M = 4
=========  =============  ==============  ===============  ===========
1          87.6 %         12.2 %          99.3 %           99.1 %
2          96.0 %         3.6 %           100.0 %          100.0 %
4          97.9 %         1.3 %           100.0 %          100.0 %
8          98.5 %         0.2 %           100.0 %          100.0 %
=========  =============  ==============  ===============  ===========

With four M = 4 frames the median ratios were 4.3 (M = 8) against 1.6 (M = 4)
on 8PSK at 14 dB and 10.9 (M = 4) against 1.8 (M = 8) on QPSK at 8.5 dB. At
15 dB the eighth power of QPSK holds a real line (median ratio 7.6), but the
fourth power stays far ahead (25). An eighth-power line taken on QPSK would
still give the right frequency, only the seed would run with M = 8.

Four frames more than a warm search with M = 8 alone cost 256 symbols, so the
result comes about 975 to 1,040 symbols after the start (see Search latency).
Eight M = 4 frames would cost another 256 symbols for 0.6 % more lines on
8PSK. With larger ``search_frames`` both accumulations take that many frames.

The alternation also takes a noise bin more often when the carrier lies
outside the window. With the line 0.02 to 0.1 Rs from the prediction, the same
model accepted a window bin in 26.9 % of the 8PSK returns at 14 dB (5.4 % for
the eight-frame search with M = 8 alone) and in 19.4 % of the QPSK returns at
8.5 dB (43.0 % for a one-frame search with M = 4 alone). With eight M = 4
frames the figures were 10.3 % and 13.2 %. Such a result moves the FCW by at
most the window and starts no cold search.

The unit tests in ``dv/tests/acq`` (``acq_search``) check the alternation on
the RTL against the channel's offset, with the three-quarter-bin bound of the
other search tests. They ran on the RTL of 026a31e and all passed:

============================  ==================================================
test                          case
============================  ==================================================
``search_alternate_8psk``     8PSK at 14 dB, lines -0.004, +0.001 and +0.0065 Rs
                              from the prediction, reset window, one frame
                              configured, found with M = 8, within 0.12 bin
``search_alternate_qpsk``     QPSK at 8.5 dB (-0.0055, +0.002 Rs) and BPSK at
                              6 dB (+0.0035 Rs), found with M = 4, within
                              0.14 bin
``search_alternate_outside``  8PSK at -0.06 Rs and QPSK at +0.05 Rs, 16 frames
                              configured, nothing found
``search_alternate_wide``     window of Rs/8, clamped, with 8PSK at 20 dB at
                              +0.075 Rs (M = 8 bin 38) and QPSK at -0.07 Rs
                              (M = 4 bin -18) found with their M
``search_alternate_sparse``   input at 40 % of the full rate, 8PSK and QPSK
                              found with their M
``search_not_alternating``    warm searches with M = 4 (one frame) and M = 8
                              (eight frames) and a cold search with the
                              alternate input set do not alternate and report
                              the M they were started with
============================  ==================================================

Timeline to lock
~~~~~~~~~~~~~~~~

The budget of the specification is 256 symbols from return to both lock
detectors asserted. Counted from the first unblocked sample:

=====================================  ============================================
step                                   length
=====================================  ============================================
prediction                             35 cycles (9 symbols at 100 Msym/s, less
                                       than one at lower rates)
timing window to its first estimate    64 symbols at every roll-off, after the
                                       symbols still tagged blocked in the matched
                                       filter, with timing lock on it when the
                                       extrapolation holds, otherwise on the third
                                       estimate (two agreeing steps), one segment
                                       (``L/8`` symbols) apart each
carrier seed after the FCW load        24 symbols of pipeline, then two seed blocks
                                       of ``2^seed_log2`` (at most 32) symbols,
                                       and after a gap past ``phase_gap_ticks`` the
                                       blocks start after the 80-symbol seed wait
carrier lock window                    at most 32 symbols, times ``lock_enter``
warm search, one 64-symbol frame       1,000 to 1,250 cycles (250 to 313 symbols at
                                       one sample per cycle, see Search latency),
                                       and with M = 8 eight frames, 2,790 to 3,045
                                       cycles (698 to 761 symbols). Its result
                                       steps the FCW and does not re-seed, so the
                                       loops may lock before it
=====================================  ============================================

The weights of the extrapolated timing phase against the first short-window
estimates are given per roll-off in "Blind timing and interpolator" (Restart
after a gap), with the timing relock times measured there.

After a gap past ``phase_gap_ticks`` the timing lock usually comes on the
third estimate, about 206 symbols after the return, which leaves 50 symbols
for one more segment. Roll-off 0.20 takes the magnitude envelope because the
squared envelope missed that margin with BPSK at 6 dB. At the 1 s return of
``reacq-bpsk_r020_1m_s1`` (a timing step of 0.807 symbol, RTL of ``acc051f``)
the carrier locked after 213.5 symbols and the timing only after 302, because
the three 32-symbol segments of the squared envelope from 110 to 206 symbols
after the return pointed 0.26 to 0.52 symbol away, and two agreeing steps had
to wait for the windows of 160, 192 and 224 symbols. Path 0 of
``reacq_div-bpsk_r020_100m_s1`` locked its timing after 263.75 symbols at its
1 s return for the same cause (recorded in commit ``8dbc375``). The squared
envelope spreads by 0.32 samples over 64 symbols of BPSK at 6 dB and roll-off
0.20, and the magnitude by 0.12 samples. With the magnitude the first return
locks after 213.5 symbols (RTL of ``4ae2d7f``), and both paths of the second
run locked within 214.75 symbols at every return (recorded in commit
``a591280``).

Two top-level tests of ``make targets`` measure the time from the return of
the signal to both lock detectors asserted (PATH_STATE[4] and [5], polled every
16 cycles) at one sample per cycle, roll-off 0.20, Es/N0 30 dB, after a
200-symbol dead input that ends in mid-payload, with one 64-symbol warm search
frame and STORE U = 4, so that the entry is learned before the gap. Each test
also requires the return to count a warm acquisition. The figures were
recorded in commit ``429a7bf``.

==============================  ===================================  ==============================
test                            traffic after the return             both locks after the return
==============================  ===================================  ==============================
``warm_return_into_8psk``       8PSK, M_acq = 4, stored order 8PSK   561 cycles (140 symbols)
``first_burst_after_blockage``  BPSK and QPSK                        543 cycles (136 symbols)
==============================  ===================================  ==============================

About 40 symbols of each are the blockage detector's exit delay and the
prediction, before ``ACQ_WARM`` is entered. In both runs the loops locked on
the prediction while the warm search was still running, and the path reached
``ACQ_TRACK`` after the search result, 298 and 325 symbols after the return.
Roll-off 0.05, 0.10 and 0.35, lower Es/N0, drift over long gaps and 1 Msym/s
were not run here.

A third target, ``warm_return_timing_step_8psk``, runs the seed wait at the top
level in both builds. It returns into 8PSK at Es/N0 14 dB after a gap that
takes 30 dB off the signal and leaves the noise, with PHASE_GAP at 4 ticks and
the channel's timing phase moved by 0.807 symbol at the return. In the
single-path build both locks came 795 cycles (199 symbols) after the return
and every burst after the next UW decoded with no erasure (recorded in commit
``39c97d5``). The test also passes without the seed wait (759 cycles), so it
does not show the fault that the wait addresses. That fault was seen only in
the ``make reacquisition`` runs named in Warm reacquisition.

Saturation flags
----------------

=====  ======================================================
bit    source in ``bgl_freq_search``
=====  ======================================================
0      input normalization
1      squaring stages and limiter output (neither can occur)
2      FFT rescaling and twiddle rounding, real frames only
3      bin power
=====  ======================================================

Verification
------------

``dv/tests/acq/test_acq.py`` runs three benches with checkers from
``dv/sva/acq.f``:

- FFT: white noise at one sample per cycle and with random gaps, tones on and
  between bins near full scale, and an overload that must saturate.
- Search: synthetic matched-filter output (shaped with roll-off 0.20, filtered
  with 0.35, AWGN) at Es/N0 6 dB for BPSK and QPSK with M = 4 at -0.125,
  -0.081, -0.029, 0, 0.047, 0.103 and 0.125 Rs, BPSK with M = 2, 8PSK with M = 8
  at 6 dB and 15 dB, a third of the sample rate, noise alone, a warm window that
  finds a line inside it and reports failure for lines outside it, and a
  restart in mid-search. The estimate must be within 0.75 bin of the true
  offset. With M = 8 a multiple of Rs/8 is accepted, because the controller
  resolves that ambiguity. ``search_in_range`` runs every M on BPSK, QPSK and
  8PSK at RMS levels of 5,800, 8,192 and 11,600 and must see no saturation
  flag at all, and ``search_after_gap`` starts searches just as the signal
  comes back from a quiet gap, which must find the line with no flag.
- Search level: ``search_level_step`` (``cocotb_search_level.py``) replays a
  recorded warm return, the matched-filter output of path 0 after the 0.1 s
  gap of ``reacq_div-qpsk_r020_1m_s1`` (``dv/tests/cases``), into a warm
  search with M = 4 and one configured frame. It runs once as recorded, with
  a gain block summing to 2,099,777, and once scaled by 0.99, so that the two
  gains differ by one shift. The bench aligns the FFT frame grid so that both
  searches mark the recorded frames, and each must find the line within 0.75
  bin of the prediction.
- Controller: a behavioural stand-in drives the search results, lock
  detectors, frame lock, blocked tag, integrator, sample valids (60 %) and
  ticks through cold acquisition, blockages of each length, failed warm
  searches, trials and the M = 8 retry. Its carrier lock drops two cycles after
  each reseed, as carrier recovery's does. A model in the bench checks every
  step against the rule of FCW steps, value and cycle, with 6 samples and 3
  cycles of delay in this build. ``ctrl_step_delay`` holds a step back with no
  samples, merges two moves into one step and drops a step at a reseed, and
  ``ctrl_trials`` finds a line with the locks still up from before the trial.
  A stand-in of the offset store answers each prediction 35 cycles after the
  request from a table the test sets, with the order set, the error bound
  and a single order that no set gives, so that a use of
  ``store_acq_order_i`` shows.
  The stand-ins of timing and carrier recovery drop their locks two cycles
  after a timing restart and a reseed. ``ctrl_warm_order`` checks that the
  warm search and the hunting loop take an entry of one order (8PSK and BPSK
  with M_acq = 4) and that the cold search after a failed warm search returns
  to M_acq,
  ``ctrl_store_confirm`` that a confirm reaches the store only outside a cold
  search, that track follows the tracking state and that restart pulses at a
  lock loss and a search start, not at a gap that resumes, and never while
  tracking goes on, ``ctrl_short_gap_settling`` that a short gap while
  settling after a lock loss resumes settling with its gears, FCW and trust
  and no search, while a long one takes the prediction,
  ``ctrl_carrier_select`` that the entry follows CTRL carrier select at
  search starts and returns, ``ctrl_carrier_change`` that a change of the
  selection in tracking, settling, a cold search and a warm search takes the
  return path with the entry latched at the prediction request (restart
  pulse, loops held, no confirm passed, no blockage counted, the entry's rate
  loaded), also for a change back during the prediction wait,
  ``ctrl_timing_rate`` that every warm start loads the entry's rate, and
  ``ctrl_retry_flapping`` that a false M = 8 lock which drops and returns
  every 19 ticks still gets its retry ``retry_ticks`` after the line was
  loaded, and ``ctrl_warm_window_lock`` that the carrier lock is cleared in
  ``ACQ_WARM`` exactly while the integrator lies outside the window (at
  +-(W + 1) and not at +-W, with a window past Rs/8 taken as Rs/8), that such
  a lock takes no tracking gear, and that nothing is cleared outside a warm
  search.
- The line timer, start-up and disable rules run with a RETRY window far past
  every line, so that the line timer alone ends it. ``ctrl_line_timer`` checks
  exits after 2,048, 4,096 and 8,192 samples without lock, a backoff cleared
  by frame lock with the count from its fall, and an exit with the timing
  lock alone. ``ctrl_line_timer_m8`` checks the
  other line after 2,048 samples, the cold search 4,096 samples after the
  retry, and a short RETRY window ending a line first. ``ctrl_line_confirmed`` drives UWs 4,000
  samples apart in frame lock and checks that the line is left for a cold
  search, not the other line, 4,512 samples after frame lock falls, that the
  floor holds for the next line and that a restart clears it.
  ``ctrl_line_held`` checks that a line with both locks and a steady lock
  is kept past eight times W while its verdict is awaited and is left
  67,072 samples after a verdict on the carrier, and
  ``ctrl_line_held_lock_loss`` that a held line losing a lock gets W from
  the loss and is held again when the lock returns.
  ``ctrl_line_framed_lock_loss`` drives UWs 8,000 samples apart in frame lock
  and checks that a carrier lock lost for 1,536 samples keeps the line, and
  that a lasting loss re-seeds the line 2,048 samples after it and twice more
  2,048 samples apart without frame lock (warm form, bound 0, acquisition
  gear, frame sync restart, the FCW at the total of the last steady tracking
  lock, no search), until the lock is back. ``ctrl_line_judged``
  checks that a line with both locks and no steady lock is kept past four
  times W until its verdict and left W after a verdict on the carrier, that
  a lock falling past W before the verdict ends the line at once, and that a
  line becoming steady after its verdict is held. ``ctrl_line_off_twice``
  checks that a held line stays on one off verdict, also when an on verdict
  parts two off ones, and is left at once on the second off verdict in a
  row. ``ctrl_line_check_off``
  checks that a verdict off the carrier retries the other M = 8 line at once,
  that it leaves nothing without carrier lock, during a header or under frame
  lock, that it starts a cold search once those end, and that this exit
  counts in the backoff. ``ctrl_header_busy`` checks that no line is left on
  the timer while a header is read. ``ctrl_line_back`` checks the way back to
  the line on frame lock during a cold search (FCW and step, roll-off,
  hunting M, no reseed or frame sync restart, the later result dropped, the
  backoff cleared). ``ctrl_line_back_restart`` checks the same way back after
  a restart in tracking and after a disable in tracking and the enable, and
  ``ctrl_resume_judging`` that a resume past ``phase_gap_ticks`` keeps a locked
  line awaiting its verdict past W, which is judged again after the relock,
  and gives W from the return to a line that does not relock.
  ``ctrl_first_sample`` writes M_acq, ``base_fcw`` and the roll-off before the
  first sample, and again between a disable and an enable, and checks that
  the path stays idle until the next sample, which starts the search with
  them. ``ctrl_disable_locks`` checks the holds, the timing and frame sync
  restarts and the carrier lock clear while disabled.
- The warm-start rules have tests of their own:

  =========================  ==================================================
  test                       rule
  =========================  ==================================================
  ``ctrl_seed_form``         a warm start re-seeds in the warm form with the
                             entry's bound, held through a warm result that
                             steps the FCW with no reseed. After a failed warm
                             search the cold search does not re-seed, and its
                             line re-seeds in the cold form with bound 0 and
                             no step after the reseed
  ``ctrl_seed_form_retry``   the M = 8 retry after a cold line re-seeds in the
                             cold form, also on a path that had warm starts
  ``ctrl_warm_orders``       8PSK in the set raises alternate with M = 8 for
                             the search and the hunting loop. A line found
                             with M = 4 re-seeds at M = 4 in the warm form
                             with no step, one found with M = 8 steps, and
                             one found with M = 4 under frame lock moves the
                             hunting M with a step and no reseed. Sets without
                             8PSK take their highest order and never
                             alternate, and an empty set takes M_acq
  ``ctrl_cold_alternation``  after an 8PSK entry the cold searches take 4, 8,
                             4, 8 from the fallback on, also after a stale
                             entry. A cold line found with M = 8 hunts at 8,
                             and a restart and the next return on a set
                             without 8PSK end the alternation
  ``ctrl_cold_order``        after an 8PSK header (or the reserved code) the
                             cold searches take 8, 4, 8, 4, after a QPSK
                             header 4, 8, 4, also on a stale entry. A header
                             confirmed on another entry and a restart leave
                             M_acq first
  ``ctrl_warm_lock_wait``    a warm line without both locks falls back cold
                             with ``warm_fail`` and the base FCW after 1,024 or
                             1,025 sample valids. Locks 924 sample valids after
                             the line keep the path on it, and frame lock ends
                             the wait, with the line timer still counting from
                             the result
  ``ctrl_gap_from_lock``     with GAP 60 and PHASE_GAP 20 ticks, a 3-tick gap
                             while settling before any tracking lock takes the
                             prediction, and 10 ticks resume tracking. 40
                             ticks resume settling with a timing restart (no
                             prior, no rate load, timing gear off, carrier
                             gear kept) and no search, reseed or frame sync
                             restart. A 3-tick blockage before the relock
                             restarts the timing again, and 10 ticks after the
                             relock resume tracking. A 3-tick blockage 5 ticks
                             into the warm search after a 70-tick gap gets no
                             timing prior
  =========================  ==================================================

``wrong_line_retry_8psk`` (``dv/tests/perf``, ``make targets``) runs the path
on 8PSK at 13.80 dB with M_acq = 8 and a retry window of 128 ticks from a cold
start, with the carrier at +0.00781 Rs. The cold search took the line at
-0.11747 Rs, the path entered ``ACQ_TRACK`` 18 times over the run as the false
lock came and went, and the retry of the other line brought frame lock at
matched-filter sample 18,990 (symbol 4,748), within the test's 12,000 symbols
(recorded in commit ``8e46f86``).

``dv/tests/store`` runs ``bgl_offset_store`` against the Python reference
model in ``dv/model/bglmodel/store.py`` (learning, extrapolation, age
saturation, confirm rules, register access and its meeting with confirms and
updates, random sequences with every way of withdrawing trust), with the
checkers of ``bgl_offset_store_sva`` and the cover points of
``bgl_store_cover``. The trust rule has tests of its own:

==================================  ==============================================
test                                rule
==================================  ==============================================
store_trust_interval                no write without a confirm, none for an
                                    interval one tick short, the interval counted
                                    from the rise of trust
store_trust_withdrawal              lock loss and gear drop of each loop, carrier
                                    select moved, entry index moved, restart pulse
                                    and end of tracking each stop the writes until
                                    a confirm, and the next write re-anchors
store_gap_reanchor                  1,200 FCW per tick learned, a 50,000-tick gap,
                                    re-anchor keeps the drift exactly
store_anchor_after_register_write   a write of the learned entry makes the next
                                    write a re-anchor, another entry's does not
store_timing_rate                   the rate only with trusted writes, none from a
                                    lock after a lock loss
store_drift_saturation              a flag for a step saturating at either limit,
                                    none for a re-anchor or a plain step
store_cover_from_reset              a saturated write held in the update stages
                                    before the first reset does not hit the
                                    drift saturation cover point
store_default_interval              reset values: a re-anchor and two steps
store_dense_ticks                   ticks 1 to 4 cycles apart: each write has the
                                    frequency, rate and stamp of its own tick
store_lock_at_interval_tick         a lock lost in the cycle of the tick that ends
                                    an interval drops its write, one lost a cycle
                                    later does not
store_skipped_interval              an interval that ends while an update is in
                                    flight is not written, and the next write
                                    re-anchors
==================================  ==============================================

The checker asserts that trust needs a confirm since the last withdrawal and
both loops held, that an update starts only after a whole interval of trust,
that trust still holds in the cycle of that tick, that the first write after
trust opens or after a skipped interval is a re-anchor which keeps the drift,
that an update writes the frequency measured at its tick and the count of that
tick as the stamp, that learned fields change only with a register write or an
update of their entry, and that a saturation flag follows an alpha-beta write.
The controller's checker asserts the restart on a carrier change, that the
entry moves only at a prediction request or a cold search start, and the rate
load with every warm start. For the warm-start rules it asserts that the seed
form and bound change only with a reseed, that the cold form has bound 0, that
a warm start re-seeds in the warm form and a cold line in the cold form, that
the search's M, alternate and warm flag change only at a search start, that
alternate comes only with a warm search at M = 8, that the hunting M equals
the search's at each start and changes only at a start, a reseed or a warm
result, that the first cold search after a prediction on an entry with 8PSK
takes M = 8 exactly when the last confirmed header on that entry carried
8PSK, that a warm line without frame lock leaves ``ACQ_SETTLE`` within three
cycles of 1,024 sample valids and falls back cold only after that many, and,
from a tick count of its own since the last tracking lock, that a resume and
a timing prior stay within their limits (one tick of slack for
the registered compares) and that a resume past the phase limit restarts the
timing window and settles.

``dv/tests/path`` drives ``bgl_demod_path`` with channel-model samples and
checks every saturation flag from the derotator on, the search included.
Three of its tests cover this unit:

===================  ==================================================  ==============================================
test                 conditions                                          result
===================  ==================================================  ==============================================
weak_return_trial    QPSK, 16 dB, 1,000 symbols of tunnel, then 9 dB     trial 289 symbols after the return, line
                     weaker (7 dB), TRIAL_DELAY 80 ticks (1,280          1,231 symbols later, lock and reload 101
                     symbols), TRIAL_PERIOD 200                          symbols after that, tag clear 17 symbols on,
                                                                         every burst from the allowance on delivered,
                                                                         27 wrong bits in 960 symbols
warm_step_tracking   QPSK, 16 dB, 300 symbols of dead input with a       warm step +0.00603 Rs taken by the centred
                     0.006 Rs carrier move, GAP 5 ticks, STORE U = 4     symbol, 3.2 deg (limit 8), no slip
short_gap_settling   QPSK, 15 dB, carrier lock threshold 0x7FFF so the   settling resumed with no search, every burst
                     path stays settling, a 48-symbol gap in a payload   from the first delivered one whole, erasures
                     with the noise left, BLOCK_THRESHOLD 0xC0008000     only in the burst under the gap
===================  ==================================================  ==============================================

The figures of the first two rows were recorded in commits ``710b022`` and
``38dda81``, before the blockage entry was confirmed over two windows, which
delays every ingest output by 64 samples.
Both tests pass on the current design, and their figures were not read
again.

The path bench's cold acquisition at 6 dB (``make acquisition``,
``path::acquisition_bpsk_6db`` and ``path::acquisition_qpsk_6db``) gave, in
symbols to both locks at -0.125, -0.06, 0, 0.07 and 0.125 Rs, 1,523, 1,491,
1,459, 1,459 and 1,491 for BPSK and 1,555, 1,459, 1,459, 1,523 and 1,459 for
QPSK. These figures were recorded with the RTL of ``710b022``. ``path::acquisition_8psk_6db``
misses the target and is a listed failure, and its lock times are not recorded
in these notes.

In the search bench, 8PSK at 6 dB with M = 8 finds no line at any offset
(``acq_search::search_8psk_6db``, listed), as the design review expected
(R1).

``dv/tests/acq/test_acq_target.py`` (marker ``target``, run by ``make
targets`` but not by ``make acquisition``, tests ``top::cold_bpsk``,
``top::cold_qpsk`` and ``top::cold_8psk``) measures cold acquisition on the
whole block: framed bursts through the channel model at Es/N0 6 dB, roll-off
0.20, 50 ppm clock offset, offsets of -0.125, -0.06, 0, 0.07 and 0.125 Rs, 16
search frames and a threshold of 2.0, counting symbols from the first sample
to both lock detectors. The target is 2,048 symbols. All three cases were run
with the other units at their register defaults. M_acq is 4 for BPSK and QPSK
and 8 for 8PSK, and the search error is in bins of M = 4:

==========  ==========================  ==========================  ============================
offset, Rs  BPSK: error, both locks     QPSK: error, both locks     8PSK: searches, both locks
==========  ==========================  ==========================  ============================
-0.125      +0.00 bin, 1,550 symbols    -0.09 bin, 1,523 symbols    wrong peak, false lock 4,435
-0.06       -0.03 bin, 1,521 symbols    -0.06 bin, 1,489 symbols    5 without a line, none
0           +0.00 bin, 1,457 symbols    -0.10 bin, 1,457 symbols    wrong peak, false lock 4,433
+0.07       -0.03 bin, 1,521 symbols    +0.08 bin, 1,457 symbols    right peak, 2,833
+0.125      -0.14 bin, 1,489 symbols    -0.18 bin, 1,457 symbols    wrong peak, false lock 3,185
==========  ==========================  ==========================  ============================

The table was recorded with ``fb54947``. BPSK and QPSK gave the same errors
and lock times with the RTL of ``710b022``, and 8PSK was not run again on
it. The whole block and the path bench build their own stimulus, so
their lock times differ by a few symbols (1,457 to 1,550 here against 1,459 to
1,555). Neither bench's figures were recorded again after ``710b022``, and the
two-window blockage entry added since delays every ingest output by 64 samples
(16 symbols). The search is done about 1,356 symbols after the first sample
(the first search after reset waits for its gain, see M-th power), and both
loops lock within about 200 symbols of it. BPSK and QPSK meet the target at
every offset. 8PSK with M = 8 misses it as the design review expected (R1),
and three of its five runs end with both lock detectors asserted on a wrong
peak, which only the frame-lock retry can leave.

Not built and known weaknesses
------------------------------

- A carrier lock held away from the carrier in a warm search is the open
  fault of the warm-start rules. We traced three cases of
  ``dv/tests/reacq/warm_start_cocotb.py``. In ``cold_after_warm_fail`` the
  carrier is 0.05 Rs from the prediction, the loop cannot pull in and stays at
  the prediction inside the window, and one 32-symbol window reads 0.26
  against the threshold of 0.25 by chance, so with ``lock_enter`` 1 both locks
  hold until the warm search fails. In ``false_lock_inside_window`` the
  acquisition gear pulls an 8PSK loop in while it slips through pi/4, windows
  taken between slips pass the threshold, and the tracking gear taken on that
  lock stops the pull-in 3.3e-3 Rs off. The detector works on cos(8e), which
  a slip of pi/4 leaves unchanged. A lock entry that needs two windows in a
  row cured the first case on a branch and made 8PSK warm returns lock after
  up to 530 symbols, so it was not merged. A second branch entered lock only
  on windows in which the integrator moved by at most Rs/1024 and cured
  neither case. The loop 0.05 Rs off averages its error over the beat, so its
  integrator moves by only 0.2 to 1.2 Rs/1024 per window, and the 8PSK loop
  held off the entry at 593 symbols then slipped slowly through its lock
  points 2.1e-3 Rs off, where a window of 0.32 entered lock at 945 symbols.
  A loop off frequency sees cos(Me) at a uniform phase, whose 32-symbol mean
  has a standard deviation of 0.125, so one window passes 0.25 about once in
  45 whatever the integrator does. Only more windows per entry or a higher
  threshold lower that rate, and both slow the normal locks, so both cases
  stay open after these two attempts.
- A QPSK or BPSK return onto an entry that carried 8PSK, after an 8PSK header
  and a failed warm search, takes a 16-frame cold search with M = 8 before
  the one with M_acq, so it misses the cold budget of 2,048 symbols (Seed
  form and hunting order). ``qpsk_return_after_8psk_header`` in
  ``dv/tests/reacq/warm_start_cocotb.py`` is that case and is a listed
  failure on both builds (RTL of ``b2342d1``). On the single-path build the
  M = 8 search found nothing and the M = 4 search after it found the line, so
  both locks came 2,536 symbols after the first cold search started. Path 0
  of the diversity build did the same. On path 1 the M = 8 search took a line
  on the QPSK traffic, and both locks came 2,056 symbols after the search
  started with the loop 6.4e-2 Rs from the carrier, then dropped after 256
  symbols. Both builds also show the open lock fault of the first item here,
  a lock held for 256 symbols in the warm search 0.022 Rs from the carrier.
- A one-frame warm search can take a noise bin inside the window. The warm
  lock wait starts a cold search 256 symbols later unless both locks come,
  but a chance lock inside those 256 symbols takes ``ACQ_TRACK``, and the
  path is then left on the noise bin until the line timer runs out (512
  symbols from the warm line with no exit since the last frame lock).
- With one-frame searches the cold search after the fallback can take a
  noise bin as well, and the acquisition gear then pulls the loop in over
  thousands of symbols. Path 1 of
  ``diversity/top::cold_after_warm_fail_one_frame_staggered`` did so on
  ``42543be`` (both locks 2,691 symbols after its cold search started). With
  the two-frame warm search with M = 4 merged beside the warm lock wait the
  case passes (``b2342d1``), but a one-frame cold search can still take such a
  bin. A cold search of the reset 16 frames takes one far less often
  (Detection and interpolation).
- Two frames do not always lift a QPSK line over the threshold. The 100 ms
  return of ``reacq-qpsk_r010_1m_s1`` missed in ``make reacquisition`` on the
  RTL of ``856a383``. Traced with ``test_reacquisition_trace`` on ``3ffca64``,
  the same return gave the same figures, and its warm search ran as
  specified, with M = 4, two frames marked 113 to 241 symbols after the
  return, past the blocked tag and the gain block, and the line as the peak
  at bin 0 of its +-2-bin window, but in QPSK payload at roll-off 0.10 the
  line read 2.45 and 0.98 times the mean on the two frames (1.80 together)
  against the threshold of 2.0. The search found nothing, so the cold
  fallback dropped both locks, taken 193.5 symbols after the return, and they
  came back after 656.75 symbols. Single frames recomputed from the traced
  search input over that payload read 0.47 to 13.3 times the mean, a third of
  them under 2.0, far more often than the NumPy sketch of Warm search with
  M = 4 gave at roll-off 0.05 and 0.20.

- The return waits 35 cycles in ``ACQ_BLOCKED`` for the prediction, which is
  9 symbols of the budget at 100 Msym/s.
- The total frequency given to the store counts a step from the cycle it
  leaves the controller, and the loop integrator takes it a few cycles later
  with its symbol. A tracking update sampled in those cycles learns an error of
  one step, damped by the alpha gain.
- A path whose lock detector flaps learns nothing, because every drop
  withdraws trust until the next accepted UW.
- The window clear catches a loop that slips outside the window, not one that
  slips inside it. With enter 1 a single window above the threshold locks a
  loop that is still a fraction of a window off, and the tracking gear taken on
  that lock in ``ACQ_WARM`` stops the pull-in. The seed's rate range,
  +-1/(2 M N) cycles per symbol, equals the reset window for QPSK with N = 16
  and is half of it for 8PSK, so an 8PSK return between half a window and a
  window off can be left that way. No test covers it.
- The drift estimate is dominated by loop noise at short update intervals. In
  four cases of ``make reacquisition`` (QPSK at roll-off 0.05, 0.10 and 0.20
  and 8PSK at 0.20, Es/N0 of the specification, 100 Msym/s, seed 1, STORE with
  U = 4, alpha 1, beta 3), the drift stored before each of the 16 blockages
  ranged from -351 to +366 FCW per tick while the channel drifted by +200.
  Those runs predate the trust rule and the reset values derived above. The
  later nominal runs at the reset values do not learn the drift at 1 Msym/s
  either (README, Known issues, offset store learning).
- The first write after trust opens comes one interval (1,024 ticks at the
  reset value) after the confirm at the earliest, and up to two bursts after
  a return at 1 Msym/s, so an entry is not refreshed in that time.
- The store's shifts and the prediction's product round toward minus
  infinity and not to the nearest even value, which leaves a bias below one
  LSB of each result.
- A trial is a cold search. A signal that returns at full level while a trial
  runs is therefore acquired cold, which is why trials start only after 3 s.
- At Es/N0 7 dB the carrier lock detector drops single windows after a trial,
  and the path moves between ``ACQ_SETTLE`` and ``ACQ_TRACK`` with them (ten
  times in 3,500 symbols in ``weak_return_trial``). The bursts are delivered
  all the same.
- The step delay assumes the pipeline latencies named above. A change in the
  derotator, matched filter or interpolator latency must be followed in
  ``bgl_demod_path``, and ``warm_step_tracking`` shows a miss of four symbols
  or more.
- On a warm return with M = 8 the carrier seed sets the loop integrator from
  two 16-symbol blocks of the eighth power, whose rate spreads by about
  5.7e-4 Rs at 8PSK and Es/N0 14 dB on a NumPy model with ideal timing. The
  seed's rate wraps at +-Rs/256, half the reset warm window, so a spoilt block
  shows up as a rate near +-3.9e-3 Rs. In the 96 returns of
  ``warm_return_8psk_s<seed>`` with eight frames, the seed left the loop
  1.8e-4 Rs off the carrier at the median, further off than the prediction in
  26 returns. The ten returns that locked after 256 symbols (272.75 to 596.75)
  had 3.5e-4 to 4.1e-3 Rs left, the worst two near the wrap. Four first whole
  bursts were lost, three after such late locks and one after a lock in time
  with 4.8e-4 Rs left. The traces of seeds 6 and 7, taken with one frame, show
  the mechanism. The loop takes its narrow tracking gear at its first lock
  window, and the residual leaves a mean phase error of 4 to 10 degrees over
  the next payload. The carrier lock then falls, which returns the loop to its
  acquisition gear, and the burst is slipped or fails RS. In those traces the
  first estimate of the new timing window reached the tracker 134 to 138
  symbols after the return, about when the first seed block starts, so the
  80-symbol seed wait may end before the corrected timing reaches the seed
  (not shown for every return). The warm form of the seed now clamps its rate
  to the prediction's error bound, so the prediction's frequency stands
  (Seed form and hunting order).
- A return on an entry that carried 8PSK hunts at M = 8 until the warm
  result, which comes 698 to 761 symbols after the return with eight frames.
  On BPSK or QPSK traffic at their lowest Es/N0 the eighth power carries
  little phase, so such a return meets the 256-symbol budget only if the
  loop locks at M = 8 on that traffic, and the reseed at the result costs a
  further seed and lock window. No path or top-level run has measured it,
  because the alternating search, the order set of the store and the warm
  form of the seed were not in the tree with this controller.
- With the alternating warm search the controller gives the search M = 8 on
  ``acq_search_m_log2_o``. The search takes M = 4 for the other frames from
  ``acq_search_alternate_o``.
- The seed wait ends before the first timing estimate of the new window is in.
  The window counts from the warm start, and the symbols still tagged blocked
  in the matched filter and the estimate latency add to its 64 symbols. In the
  traced 10 ms returns of ``qpsk_r020`` seed 1 the first estimate reached the
  tracker 0.25 symbol after the wait at 1 Msym/s and 1.5 symbols after it at
  100 Msym/s, where the first three symbols of the first seed block were still
  interpolated at the held timing phase. A wait that ends on the first estimate
  and the interpolator's latency would close this, and it belongs to the
  controller. The strobe of that estimate is internal to ``bgl_timing_est``,
  so the fix needs an output of the timing unit and an input of the
  controller. A longer fixed count is not set reliably from one traced return
  per rate, because the delay has a part in samples and a part in cycles, and
  the symbols still tagged blocked at the warm start depend on the 35-cycle
  prediction wait. Either form moves the seed of every warm return past
  ``phase_gap_ticks``, which only the reacquisition table can check, so
  neither was built.
- The M = 8 retry tries one other line. At exactly +-Rs/8 three lines fall in
  the window and the retry may take the wrong one, after which a cold search
  follows.
- Level normalization is by powers of two, so the share of M-th power samples
  that the limiter clips still moves with the level within the octave, between
  about 73 and 97 % (M-th power). A finer gain would hold it in a narrower
  band at the cost of a multiplier in the normalizer.

Store learning and warm returns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The reset gains, interval and stale limit come from the derivation under
  Gains, interval and stale limit, not from a measurement on the whole block.
- A bench that compresses the tick must set a short STORE interval, because
  an entry is first written one interval (1,024 ticks at reset) after the
  first accepted unique word.
- A restart, gear drop or carrier change in the cycle of the tick that ends
  an interval is covered by the rule and the checker, but by no directed
  test.
- After a blocked unique word or a failed header the payload runs with M = 8,
  and the carrier lock detector skips it. A carrier loss without a blocked
  tag in that stretch is then seen only when the miss limit sends frame sync
  back to hunting, and the store may learn from the M = 8 loop's integrator
  in a lost burst. This was not measured.
- A warm search with M = 8 counts at least eight frames whatever SEARCH
  holds. A warm frame count of its own would be cleaner.
- The seed wait leaves little margin to 256 symbols. On the RTL of
  ``99e0367``, 8PSK returns locked in 196 to 242 symbols and BPSK ones in 197
  to 224, and 302 at one (``make reacquisition``, ``top::8psk_r020_1m_s1``,
  ``top::8psk_r020_100m_s1`` and ``top::bpsk_r020_1m_s1``). The return at
  302 was a late timing lock (Timeline to lock). With the magnitude envelope
  at roll-off 0.20 the BPSK returns locked in 196.75 to 213.5 symbols at
  1 Msym/s and 206.75 to 214.75 on both paths of the diversity build at
  100 Msym/s (``reacq-bpsk_r020_1m_s1`` and ``reacq_div-bpsk_r020_100m_s1``,
  RTL of ``4ae2d7f``). Keeping the integrator on a warm seed, or ending the
  wait on the first timing estimate, was not tried.

Measured results
----------------

Cold acquisition of 8PSK
~~~~~~~~~~~~~~~~~~~~~~~~

``path::acquisition_8psk_6db`` (``make acquisition``) took 2,611 to 4,595
symbols to both locks at the five offsets, or did not lock. No record of that
run is in the tree, and its commit was not recorded. The sweep of ``make
acquisition`` (``path::acquisition_8psk_sweep``) gives 10 dB as the lowest
Es/N0 at which 8PSK with M_acq = 8 acquires cold within 2,048 symbols at all
five offsets. At 9 dB one offset misses. Its commit was not recorded either.
On ``42a6f36`` the sweep gave 10 dB again, with both locks at 1,475 to
1,795 symbols at the five offsets.
That sweep runs the path bench's short bursts, of which about 60 % of the
symbols are the BPSK UW and header. On the top-level bursts of mostly 8PSK
traffic (``top::cold_line_8psk_10db_*``, ``make regress``) 10 dB misses the
budget in 10 of 12 single-path runs and 11 of 12 diversity runs, because the
16-frame search often ends with no line, so 10 dB holds only for traffic with
that share of BPSK symbols.

Return outside the stored window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top::return_outside_window`` (``make test``) returns QPSK at 12 dB with the
carrier three warm windows from the prediction. It must see a failed warm
search and then a cold search that locks within 2,048 symbols of its start.
The run gave one warm failure, one cold acquisition and no carrier lock
during the warm search, and both locks came 1,340.5 symbols after the cold
search started (2,580.5 after the return).

Warm returns into 8PSK
~~~~~~~~~~~~~~~~~~~~~~

With the eight-frame search, the 96 returns of ``top::warm_return_8psk_s1``
to ``s24`` found the line in 96, with the result 753 to 817 symbols after the
return. Both locks came within 256 symbols in 86 of the 96 returns, with a
median of 210.75 and a worst case of 596.75 symbols, and the first whole
burst after the return was clean in 92. Seeds 6, 7, 10, 12, 13, 14, 15, 16
and 18 are listed failures. ``s3`` runs in ``make test`` and the others in
``make targets``.

Drift learned at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top::drift_learned_then_long_gap`` and ``top::return_onto_selected_carrier``
(``make test``) drive 1,200 FCW per tick with STORE at U = 4 and beta 3. In
both builds the store held 1,054 to 1,512 FCW per tick before the gap.
