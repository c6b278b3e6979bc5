Blind timing and interpolator
=============================

Each path finds its symbol timing from the matched-filter output alone and
interpolates one symbol per four samples at the tracked instant. Two units do
this: ``bgl_timing_est`` estimates and tracks the timing phase, and
``bgl_interpolator`` turns the phase into a symbol strobe and a cubic Farrow
interpolation. Both count every matched-filter valid from reset, so they share
one four-sample grid, and the timing phase (``timing_phase_t``, unsigned Q2.16
in [0, 4)) is the symbol instant within that grid in samples. Neither unit
knows the symbol rate.

Estimator
---------

We use the Oerder-Meyr spectral line. The envelope of the matched-filter
output carries a line at the symbol rate whose phase is ``-2*pi*tau/4`` for a
symbol instant ``tau`` samples into the grid. Multiplying by
``exp(-j*pi*n/2)`` at four samples per symbol is a sign and a swap, so one
symbol contributes ``(p0 - p2) + j*(p3 - p1)``, where ``p0`` to ``p3`` are the
envelope of its four samples.

The envelope depends on the roll-off in use (``rolloff_i``):

- At 0.35 it is the squared envelope ``|x|^2``.
- At 0.05, 0.10 and 0.20 it is the magnitude ``|x|``. The squared envelope's
  line comes only from the excess band, so a 64-symbol window of QPSK at
  Es/N0 6 dB spreads by 0.84, 0.57 and 0.31 samples at these roll-offs, and
  one of BPSK by 0.32 samples at 0.20. The line of the magnitude does not
  depend on the excess band alone, and the same windows spread by 0.21, 0.18
  and 0.15 samples, and by 0.12 for BPSK at 0.20.

Roll-off 0.20 takes the magnitude because BPSK returns at 6 dB missed the
reacquisition budget with the squared envelope (see Limits and open points).
After a return with no held phase, lock needs consecutive short windows that agree within a quarter
sample, and one estimate further off than that costs two segments (see Lock
detector and the acquisition notes, Timeline to lock).

The magnitude is approximated as ``max(a, 7/8 a + 1/2 b)``, with ``a`` and
``b`` the larger and smaller of ``|re|`` and ``|im|`` (at most 3 % off). It is
kept as eight times that value, so it needs no rounding. Against the exact
magnitude the approximation moves the line by at most 0.0013 samples and
widens the spread by at most 0.006 samples for BPSK, QPSK and 8PSK at Es/N0
6 dB. These figures come from ``test_timing_weights.py``
(``test_magnitude_envelope``, ``make test``), which also prints the spreads
of 128- and 256-symbol windows, and were recorded in commit ``19e2827``.

TIMING.squared (``cfg_i.squared_envelope``) set to 1 takes the squared
envelope at every roll-off, which is the estimator that the specification
names, and roll-off 0.05 and 0.10 then keep the restart weights of the
squared envelope (see Restart after a gap). Both envelopes pass through the
same stages, so the estimate latency does not depend on the field. The field
is latched with the block length while the window is empty and stays latched
until the first symbol of the window is added, so a write applies at the next
restart. A symbol with a sample that entered the envelope stages before the
latched value changed is dropped whole, because its samples would otherwise
mix the two envelopes. The table gives the lock times of both settings in
the same runs, ``warm_r005_qpsk`` and ``warm_r010_qpsk`` against
``warm_r005_squared`` and ``warm_r010_squared`` (``test_timing.py``,
``make test``, QPSK 8.5 dB, 600-symbol gap, recorded in commit ``0a39e85``),
in symbols:

========  ====  =========================  =========================
roll-off  L     TIMING.squared 0,          TIMING.squared 1,
                cold lock and relock       cold lock and relock
========  ====  =========================  =========================
0.05      512   202, 72                    330, 136
0.10      256   138, 73                    170, 73
========  ====  =========================  =========================

Both settings relock within the specification's 256 symbols in these runs.
We ran no reacquisition target with the field set, so the relock times of
up to 330 symbols that the squared envelope had at 1 Msym/s (see Limits and
open points) are not measured again here.

- Symbol sums are added into segments of ``S = L/8`` symbols, with
  ``L = 64 << block_log2`` (64, 128, 256 or 512).
- The last eight segments are kept in a shift register and the window sum is
  updated with one add and one subtract per segment, so the estimate over the
  last ``L`` symbols is refreshed at the end of every segment.
- The window angle is taken by a sequential vectoring CORDIC
  (``bgl_timing_cordic``, 18 micro-rotations, one per cycle, 20-bit angle).
  A segment lasts at least 32 cycles, so one CORDIC is enough, and a checker
  asserts that it is never started while busy.
- The estimate is ``tau = -angle``, in Q2.18 modulo four samples.

A symbol with any blocked sample, any sample taken while
``acq_timing_hold_i`` is high, or one cut by a restart is dropped whole. It
adds nothing and does not count towards its segment, so a gap stretches the
window rather than diluting it.

Window expansion
~~~~~~~~~~~~~~~~

``acq_timing_restart_i`` empties the segments and the window and aborts an
angle in progress. The window then grows by one segment at a time up to eight.
The first estimate is taken once the window spans 64 symbols, and one follows
every segment after that.

===========  ==  ============================  =========================
L (symbols)  S   first estimate after restart  window at later estimates
===========  ==  ============================  =========================
64           8   64 symbols (8 segments)       64
128          16  64 symbols (4 segments)       80, 96, 112, then 128
256          32  64 symbols (2 segments)       96, 128, ..., then 256
512          64  64 symbols (1 segment)        128, 192, ..., then 512
===========  ==  ============================  =========================

``block_log2`` is sampled only while the window is empty, so a write takes
effect at the next restart (or at once after reset, before the first segment
ends) and never splits a window.

Unwrap
~~~~~~

The tracker works on an unwrapped phase. Each estimate is unwrapped against
the previous estimate, taking the difference modulo four samples into
[-2, 2). The first estimate after a restart is unwrapped against the tracker
phase instead, which is the extrapolated phase after a gap. While the held
phase is in use (below), every estimate is unwrapped against the held phase,
so that a chain of noisy short windows cannot walk a whole cycle away from
it. The lock detector still compares consecutive estimates with each other.
The unwrapped phase is Q6.26 and wraps silently at 64 samples, because only
differences of it are ever used.

Tracker
-------

The tracker holds a phase and a rate (samples per symbol slot, both Q6.26).
The phase advances by the rate once per grid symbol, also while the estimator
is held, so a gap is bridged at the held rate. At every estimate ``z`` the
error ``e = z - phase`` updates both:

.. code-block:: text

   phase += kp * e
   rate  += ki * e / S

A gain is ``mantissa * 2**-shift`` (``loop_gain_t``). The rate gain is divided
by the segment length, so a gear keeps its loop shape (an alpha-beta filter
with ``alpha = kp``, ``beta = ki`` per update) at every block length, and its
noise bandwidth in symbols scales as ``1/S``. The error is rounded to Q4.12
(+-8 samples, saturating) before the gains. ``acq_timing_gear_i`` selects the
acquisition gains at 0 and the tracking gains at 1.

The very first estimate after reset sets the phase directly. After that the
acquisition gear jumps to each estimate (``kp`` = 1) and, with the values
below, holds the rate, so a rate learned before a gap survives the
reacquisition. The tracking gear follows the estimates with a narrow
bandwidth.

Rate
~~~~

The symbol-clock offset belongs to the carrier's transmitter, so the rate is
kept through every gap and restart and is changed outside the loop in two
ways only.

- A cold restart (``acq_timing_measure_i`` with the restart, at every cold
  search start) measures it. From the first estimate of a full window
  (``W = L``) after the restart, the tracker takes ``2m`` consecutive
  estimates, ``m = N/S`` for a span of ``N = 512 << span`` symbols. The mean
  of the last ``m`` less the mean of the first ``m`` is ``N`` times the rate,
  because every window has the same length and their centres advance by
  exactly ``S``. The rate becomes that difference over ``N``, clamped to
  +-``rate_clamp_ppm``, and the loop step of the last estimate still adds to
  it. ``m`` and ``N`` are powers of two, so the slope is a shift and one
  rounding. The slope is loaded into the tracker rate in whichever gear is
  selected when it lands, exactly as a stored rate is loaded at a restart.
- A return onto another carrier (``acq_timing_rate_load_i`` with the restart)
  loads the rate stored with that carrier's offset store entry.

A restart, or a symbol dropped between the first and the last estimate
(blocked or held), abandons a measurement in progress, because the segments
then no longer count the symbols in between. The rate stays as it was in that
case. A measurement is not repeated until the next cold restart.

The ppm clamp is converted once per cycle to Q6.26 as ``ppm * 17180 / 64``
(268.4375 per ppm against 268.435 exactly, one ppm of the symbol rate being
4e-6 samples per symbol slot).

The rate saturates at 20 bits (Q6.26, +-1,953 ppm), so ``timing_acq_rate_o``
is the tracker rate itself, registered at each write. It is what the offset
store keeps with the entry and what ``PATH_TIMING_RATE`` reads.

Slope span
~~~~~~~~~~

The span follows from the spread ``s`` of one full-window estimate at the
lowest Es/N0. The mean of ``m`` consecutive estimates weights each segment by
the number of windows that cover it, and the two means share seven segments.
With ``8 s**2`` as the variance of one segment's phase, the slope spread in
samples per symbol is

.. code-block:: text

   sigma = 4 * s * sqrt(r * (1 - 3.9375 * r)) / N,   r = S / N

It falls as ``N**-1.5``, against ``N**-1`` for two estimates a span apart
(``sqrt(2) * s / N``), so for the same wait the mean of many spans is the
better slope.

We require the RMS slope error to be at most a third of the 50 ppm clock
offset that the specification names, so that a slope is better than starting
from zero in practically every cold start. The table gives ``s`` at Es/N0
6 dB and the slope error of the floating-point estimator, predicted by the
formula and measured by ``test_timing_slope.py`` (``make test``, 60,000
symbols and three seeds per roll-off, recorded in commit ``7b54fa8``). The last column but one is the
two-point slope that lands at the same time as the mean over 2,048 symbols.

========  ===  =====  ===================  ===================  ===========  ============
roll-off  L    s      N = 1,024 (ppm)      N = 2,048 (ppm)      two points   slope lands
                      predicted, RMS,      predicted, RMS,      4,096 apart  at N = 2,048
                      largest              largest              (ppm RMS)    (symbols)
========  ===  =====  ===================  ===================  ===========  ============
0.05      512  0.204  43.3, 37.5, 132      16.5, 13.6, 39       17.0         4,544
0.10      256  0.170  27.5, 23.8, 84       10.1, 8.5, 26        14.1         4,320
0.20      256  0.103  16.6, 14.9, 56       6.1, 5.5, 19         8.5          4,320
0.35      128  0.113  13.3, 12.2, 52       4.8, 4.3, 16         9.1          4,208
========  ===  =====  ===================  ===================  ===========  ============

The TIMING_RATE reset value selects a span of 2,048 symbols (``span`` = 2)
for every roll-off. With a span of 1,024 symbols the worst single slopes of
the floating-point estimator were 52 to 132 ppm off, worse than starting
from zero. A span of 4,096 symbols would land after about 8,400 symbols, and its
extra accuracy would soon be lost, because the tracking gear's own rate
noise at 6 dB (below) is larger than the slope error at 2,048. The slope
lands ``L + 2N - S`` symbols after the restart when no symbol is dropped.

No slope can be in at the gear change at 6 dB. The cold lock comes 105 to
585 symbols after the restart, and even a least-squares rate over all ``T``
symbols before it spreads by ``sqrt(12 * s**2 * L / T**3)``, about 900 ppm at
roll-off 0.20 with ``T`` = 137. The tracking gear therefore starts from the
rate held at the restart and learns through its integral path until the slope
lands.

Recommended gains and design noise bandwidths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

============  ===============  =====
field         mantissa, shift  gain
============  ===============  =====
``acq_kp``    8, 3             1
``acq_ki``    0, 0             0
``track_kp``  8, 6             1/8
``track_ki``  8, 11            1/256
============  ===============  =====

The one-sided noise bandwidth is ``B_L T = sum(h[n]**2) / (2 S)``, with ``h``
the impulse response of the loop per update and ``T`` the symbol period.

===========  ======================  ===================
L (symbols)  acquisition gear B_L T  tracking gear B_L T
===========  ======================  ===================
64           6.25e-2                 5.02e-3
128          3.13e-2                 2.51e-3
256          1.56e-2                 1.25e-3
512          7.81e-3                 6.27e-4
===========  ======================  ===================

The design bandwidths are stated at Es/N0 of 10 dB. The estimate is an
absolute phase measurement outside the loop, so its slope does not enter the
loop gain, and the bandwidths hold at any Es/N0. We measure the slope anyway
(about 0.99 at 10 dB, below).

At roll-off 0.20 and 10 dB one window estimate has a standard deviation of
about 0.16, 0.10, 0.06 and 0.05 samples for L of 64 to 512 (0.09 to 0.03 at
roll-off 0.35), from the floating-point model (recorded in commit
``2b2422a``). We suggest L = 128 for roll-off
0.35, 256 for 0.20 and 0.10, and 512 for 0.05.

The window estimate describes the window centre, so in the tracking gear the
phase trails a clock offset by ``rate * N/2`` for a window of ``N`` symbols.
At 50 ppm that is 0.025 samples at L = 256 and 0.05 samples at L = 512. We
measured a lead correction of the output by the tracked rate in the model and
left it out, because the rate noise it adds cost as much as the lag it
removed.

Restart after a gap
~~~~~~~~~~~~~~~~~~~

The tracker phase keeps advancing at the held rate through a gap. At a
restart it is copied into a held phase, which then advances at the same rate
for as long as the window expands. While the held phase is in use, an
estimate over a window of ``W`` symbols updates the tracker phase to

.. code-block:: text

   phase = held + w(rolloff, W) * (z - held)

so the weighting is always between the extrapolated phase and the latest,
longest window, not a recursion over the short early windows. The rate is
not updated meanwhile. The weights are powers of two:

========  ============  =============  =============  ===============  ===============  ================
roll-off  w, W 64-127   w, W 128-255   w, W 256-511   agree from W     agree within     lock lost beyond
========  ============  =============  =============  ===============  ===============  ================
0.05      1/2           1              1              64               1/4 sample       1/2 sample
0.10      1/2           1              1              64               1/4 sample       1/2 sample
0.20      1/2           1              1              64               1/4 sample       1/2 sample
0.35      1             1              1              64               1/4 sample       1/2 sample
========  ============  =============  =============  ===============  ===============  ================

With TIMING.squared set, roll-off 0.05 and 0.10 take the squared envelope
and these weights instead:

========  ============  =============  =============  ===============  ===============  ================
roll-off  w, W 64-127   w, W 128-255   w, W 256-511   agree from W     agree within     lock lost beyond
========  ============  =============  =============  ===============  ===============  ================
0.05      1/8           1/8            1/4            128              3/4 sample       1 sample
0.10      1/8           1/2            1/2            64               1/2 sample       3/4 sample
========  ============  =============  =============  ===============  ===============  ================

The reference receiver ("Recetor SDR para Comunicações DSRC", sections
5.4.3 and 6.2) found that a clock correction left at acquisition strength
while data flows causes decision errors, and proposed an abrupt correction
only during the preamble. After a return there is no preamble, and a short
window at a small roll-off is too noisy to be given full strength, so the
weight grows with the window instead.

We chose each weight as roughly the share that an extrapolation good to a
quarter sample should give an estimate of the spread of that window at
Es/N0 6 dB (the spreads under Verification). With the magnitude, 64-symbol
estimates at roll-off 0.05 to 0.20 spread by 0.16 to 0.21 samples, so the
three share one row. At 0.35 every estimate is good enough to jump to.

The held phase is dropped, and the gains of the gear apply again, at the
first estimate of a full window (``W = L``), at any estimate in the tracking
gear, and when consecutive estimates lock against it (below). It is only
taken when the tracker already had a phase, so after reset the first
estimate still sets the phase directly. The roll-off comes from
``rolloff_i``, the matched-filter set in use, and a change takes effect at
the next estimate. A cold search runs with the 0.35 set, so its restart
jumps to the estimates, and the weights of the configured roll-off apply
from the first estimate after the set is switched.

The held phase is taken only when ``acq_timing_prior_i`` is high with the
restart. The acquisition controller raises it for a warm return whose gap is
at most ``phase_gap_ticks``, and never for a cold search. After a longer gap
the window restarts with no prior: the first estimate is unwrapped against
the extrapolated tracker phase, the acquisition gear jumps to every estimate,
and lock needs two consecutive estimates that agree. The rate is kept either
way.

An extrapolation is only as good as the held rate times the gap in symbols.
We allow a quarter sample of extrapolation error, the error that the weights
above assume. With a rate error of ``d`` ppm and the top symbol rate of
100 Msym/s, a gap of ``g`` ticks (microseconds) moves the phase by
``4 * d * 1e-6 * 100 * g`` samples, so the limit is

.. code-block:: text

   phase_gap_ticks = 0.25 / (4e-4 * d) = 625 / d

For example, 0.1 ppm gives 6,250 ticks, and the 0.4 sample after 10 ms of the
same error is already beyond it. At lower symbol rates the same limit is
conservative by the ratio of the rates, and software may raise it. The reset
value takes ``d`` from the RMS rate error of the tracking gear that we
measured (under Verification).

Lock detector
~~~~~~~~~~~~~

``timing_acq_lock_o`` rises on either of two events:

- One estimate, from the window length in the table above on, within the
  tolerance of the table of the held phase (only while the held phase is in
  use).
- Two consecutive estimates that agree within 1/4 sample. In the
  acquisition gear each is compared with the estimate before it, so three
  estimates in a row are needed, and in the tracking gear with the tracker
  phase. When this locks while the held phase is in use and disagrees, the
  held phase is dropped and the tracker phase jumps to the estimate.

Lock falls after two consecutive estimates with ``|z - phase|`` beyond the
loss tolerance of the table while the window expands, and beyond 1/2 sample
once it is full. A restart clears lock (two cycles later at the port), and
the estimate that sets the phase after reset never counts as agreeing.

A quiet return therefore locks on the first estimate that confirms the
extrapolation: 64 symbols after return at roll-off 0.10 to 0.35 and 128 at
0.05 when the extrapolation holds.

Interpolator
------------

Strobe
~~~~~~

The interpolator keeps its own applied phase. A symbol at sample position
``m + mu`` is built from samples ``m-1`` to ``m+2`` and is strobed when sample
``m+2`` arrives. At each strobe the step to the timing phase at the port is
taken modulo four samples into [-2, 2) and clamped to +-1 sample, which is the
slew limit. The interval to the next strobe is four samples plus the change of
the whole part of the applied phase:

- The phase wrapping up through four gives an interval of five samples, so
  one grid slot has no symbol (skip).
- The phase wrapping down through zero gives an interval of three samples, so
  one grid slot has two symbols (insert).
- Any larger step, such as an acquisition jump, is spread over as many
  symbols as needed at one sample each.

Each output still belongs to the transmitted symbol nearest to it, so no
symbol is lost or repeated, and symbol valids are at least three samples, and
so three cycles, apart. The next applied phase is ready two cycles after a
strobe, before the third sample can arrive, and a checker asserts the spacing.

Farrow
~~~~~~

The interpolator is a cubic Lagrange Farrow structure in symmetric form. With
the taps at -3/2, -1/2, +1/2 and +3/2 around the interval centre and
``x = mu - 1/2`` (the fraction with its top bit inverted, Q0.16):

.. code-block:: text

   y  = E0/16 + (x/24) * (O1 + 2x * (3*E2 + 2x * O3))
   E0 = 9*s_inner - s_outer        E2 = s_outer - s_inner
   O1 = 27*d_inner - d_outer       O3 = d_outer - 3*d_inner

where ``s`` and ``d`` are the sums and differences of the inner and outer tap
pairs. The only constant multiply is ``x/24``. Each rail (``bgl_farrow_rail``)
is a 12-stage pipeline with one 16x16 multiply or at most two adds per stage.
Every operand of a multiply is rounded to 16 bits through ``bgl_round_sat``.

====================  ===============  ======================================================
value                 format           note
====================  ===============  ======================================================
``O3``                16 bit, LSB 8    saturates only for full-scale taps of alternating sign
``Q = 3*E2 + 2x*O3``  16 bit, LSB 32   cannot saturate for 16-bit taps
``R = O1 + 2x*Q``     16 bit, LSB 128  cannot saturate for 16-bit taps
``x/24``              Q0.20            from ``x * 21845 / 2**15``
output                16 bit           saturates on overshoot near full scale
====================  ===============  ======================================================

A symbol is tagged blocked when any of its four taps is blocked, which widens
the tag by the Farrow span. ``seq`` counts output symbols from 0 after reset,
+1 per symbol, and is reset by nothing else.

Numeric formats of the estimator
--------------------------------

===================  ====================================================
value                format
===================  ====================================================
``|x|^2``            19 bit, ``|x|^2 / 2**14``, rounded (never saturates)
``8 |x|``            20 bit, exact (at most 360,448)
symbol sum           21 bit
segment sum          27 bit (64 symbols)
window sum           30 bit, into a 32-bit CORDIC
angle                20 bit, 2*pi = 2**20
tracker phase, rate  Q6.26 samples
slope term           Q6.16, an estimate less the first, rounded
slope sum            32 bit, at most 1,023 terms (never overflows)
cold slope           Q6.26, one rounding after the shift by ``m * N``
rate                 saturates at 20 bits (+-1,953 ppm), kept in 32
ppm clamp            Q6.26, ``ppm * 17180`` rounded by 2^6
error into gains     Q4.12, saturating at +-8 samples
timing phase out     Q2.16, rounded modulo four samples
===================  ====================================================

The CORDIC micro-rotation shifts keep the 32-bit word and are part of the
algorithm, so they do not go through ``bgl_round_sat``. Every other drop of
LSBs and every narrowing does.

The bench drives the matched-filter output at an RMS of 4,096 (about
-18 dBFS). The power rounding leaves 10 bits of ``|x|^2`` at that level and
the Farrow operands keep their headroom up to about 80% of full scale.

Saturation flags
~~~~~~~~~~~~~~~~

============  ===  ===============================================================
unit          bit  source
============  ===  ===============================================================
timing_est    0    ``|x|^2`` rounding
timing_est    1    ppm clamp conversion
timing_est    2    error, phase step, rate step, slope term or cold slope rounding
timing_est    3    rate, output phase rounding
interpolator  0    Farrow operands, either rail
interpolator  1    Farrow output, either rail
interpolator  3:2  unused (0)
============  ===  ===============================================================

Latency
-------

=====================================================  ============================
path                                                   cycles
=====================================================  ============================
strobe sample (``m+2``) to symbol valid                12
last sample of a segment to ``timing_interp_phase_o``  36, of them 18 in the CORDIC
``timing_interp_phase_o`` to the applied phase         next strobe, then 2
=====================================================  ============================

At one sample per cycle the symbol valid follows the sample nearest to the
symbol instant by 13 to 14 cycles. Both figures are counted from the RTL, and
the 12-cycle interpolator latency is checked by the bench, which pairs every
symbol with the strobe 12 cycles earlier.

Ports
-----

``bgl_timing_est``:

==========================  ===  ==================  ===================================================================
port                        dir  type                meaning
==========================  ===  ==================  ===================================================================
``cfg_i``                   in   ``timing_cfg_t``    block length, envelope and gains of both gears
``sample_valid_i``          in   1 bit               matched-filter valid
``sample_i``                in   ``sample_t``        matched-filter sample and blocked tag
``acq_timing_restart_i``    in   1 bit               one-cycle pulse, empties the window
``acq_timing_gear_i``       in   1 bit               0 acquisition, 1 tracking
``acq_timing_hold_i``       in   1 bit               no accumulation, phase extrapolated
``acq_timing_prior_i``      in   1 bit               with the restart, the held phase may be weighted
``acq_timing_measure_i``    in   1 bit               with the restart, a cold start that measures the rate
``acq_timing_rate_load_i``  in   1 bit               with the restart, load ``acq_timing_rate_i``
``acq_timing_rate_i``       in   ``timing_rate_t``   stored rate of the carrier returned to
``rolloff_i``               in   ``rolloff_e``       matched-filter set in use, selects the envelope and restart weights
``timing_interp_phase_o``   out  ``timing_phase_t``  registered timing phase
``timing_acq_lock_o``       out  1 bit               registered lock
``timing_acq_rate_o``       out  ``timing_rate_t``   registered tracker rate, Q6.26, 20 bits
``saturate_o``              out  4 bits              registered flags
==========================  ===  ==================  ===================================================================

``bgl_interpolator``:

========================  ===  ==================  =====================================
port                      dir  type                meaning
========================  ===  ==================  =====================================
``sample_valid_i``        in   1 bit               matched-filter valid
``sample_i``              in   ``sample_t``        matched-filter sample and blocked tag
``timing_phase_i``        in   ``timing_phase_t``  from ``bgl_timing_est``
``interp_crec_valid_o``   out  1 bit               symbol valid, at least 3 cycles apart
``interp_crec_symbol_o``  out  ``symbol_t``        symbol, ``seq`` and blocked tag
``saturate_o``            out  4 bits              registered flags
========================  ===  ==================  =====================================

Gains and the gear take effect at the next estimate.

Verification
------------

The bench (``dv/tests/timing``) joins both units as in the path and drives
matched-filtered BPSK, QPSK or 8PSK from the project channel model: random
symbols, RRC pulse shaping evaluated at receiver sample times with a
fractional delay and a 50 ppm clock offset, AWGN, and the RRC matched filter.
It plays the acquisition controller: a restart at the start and on return
from a gap, the acquisition gear after a restart and the tracking gear from
lock on, and ``rolloff_i`` set to the roll-off of the channel. Symbols are
scored from 64 symbols after lock (from one block length after the cold lock
in the warm tests). Every test checks:

- each output against the floating-point cubic of its own four input samples
  at the applied ``mu`` (within 3 LSB)
- the blocked tag against the four-sample span
- ``seq`` starting at 0 and stepping by 1
- no saturation flag
- the transmitted index of every scored symbol, which must step by exactly
  one, and the hard decisions against the transmitted symbols
- the EVM against a genie receiver that interpolates the same samples at the
  transmitted instants (within 0.5 dB), and its error count where it has
  errors. At Es/N0 of 6 to 14 dB the error count may instead reach the
  99.9 % Poisson quantile of the theoretical symbol error rate 0.5 dB below
  the channel's Es/N0.

Cold tests must lock within 2,048 symbols (the specification's cold budget)
and warm tests within 256 symbols of the return. In the warm tests the
estimator is held through a dead gap of 600 symbols after 3,000 symbols and
restarted on return. The ``shifted`` tests also cut two samples out of the
gap, so the signal's timing moves by half a symbol against the held phase,
the worst case for the extrapolation, and they have the cold budget.

Two tests check the envelope that TIMING.squared selects at roll-off 0.05,
with L = 64 and QPSK at 6 dB, where the lines of the two envelopes are far
apart. They compare every estimate with the model's line of the same window
in the units of the specification (``|x|^2 / 2**14`` rounded, or ``8 |x|``).
The tolerance is 0.002 samples plus the angle that 18 truncated CORDIC
micro-rotations can cost on that line, which reaches 0.48 samples on a line
of 24 LSB. At least a quarter of the estimates must also be 0.1 samples
beyond that tolerance from the other envelope's line.
``squared_r005`` sets the field from reset. ``squared_at_restart`` sets it
inside a running window, expects the magnitude until a restart and the
squared envelope after it, and lets the first window after the restart
start within one symbol of the restart sample. ``warm_r005_squared`` and
``warm_r010_squared`` repeat ``warm_r005_qpsk`` and ``warm_r010_qpsk`` with
the field set.

``test_timing_weights.py`` recomputes, from the floating-point estimator at
Es/N0 6 dB, the spread of 64-, 128- and 256-symbol estimates at every
roll-off and checks that each restart weight is within a factor of two of
``0.25^2 / (0.25^2 + spread^2)``, the weight for an extrapolation good to a
quarter sample. It takes the envelope of each roll-off. The spreads it finds
are 0.21, 0.14 and 0.10 samples at roll-off 0.05, 0.19, 0.13 and 0.09 at
0.10, 0.16, 0.11 and 0.08 at 0.20, and 0.16, 0.11 and 0.08 at 0.35 (recorded
in commit ``19e2827``). With the squared envelope it found 0.82, 0.61 and
0.40 at 0.05, 0.54, 0.30 and 0.18 at 0.10, and 0.26, 0.15 and 0.10 at 0.20
(recorded in commit ``4c74757``).

The checkers in ``dv/sva`` assert the symbol spacing, the strobe spacing, the
strobe interval range, ``seq``, the single CORDIC in use, the window fill and
length of every estimate, and for the held phase that it exists only after a
restart of a tracker with a phase, serves only the acquisition gear while the
window is shorter than L, holds the rate, and is dropped with a jump when
consecutive estimates lock against it. They also assert that a measured or
loaded rate is the tracker rate in the next cycle, in either gear.

Results (``make test`` runs all but the last five rows, ``make targets`` runs
those):

==============================  ==================================================  ==========================  =======================================================
test                            conditions                                          lock (symbols)              result
==============================  ==================================================  ==========================  =======================================================
``acquire_r020``                0.20, L 256, QPSK 13 dB, +50 ppm, 70% valids        137                         0 errors in 3,779, EVM -13.05 dB (genie -13.07)
``acquire_r035``                0.35, L 64, QPSK 13 dB, -50 ppm, no restart         88                          0 errors in 3,827, EVM -12.93 dB (genie -12.96)
``acquire_r020_low_snr``        0.20, L 512, QPSK 10 dB, +50 ppm                    202                         9 errors in 3,714 (genie 9), EVM -9.88 dB (genie -9.93)
``strobe_skip``                 0.35, L 128, QPSK 13 dB, -50 ppm                    106                         one skip, 0 errors in 2,811
``strobe_insert``               0.20, L 256, QPSK 13 dB, +50 ppm                    138                         one insert, 0 errors in 2,779
``gap_return``                  0.20, L 256, QPSK 13 dB, 600-symbol dead gap        138, then 73 after return   0 errors, no symbol lost across the gap
``acquire_r005_cold_qpsk``      0.05, L 512, QPSK 6 dB, +50 ppm                     202                         175 errors (genie 177), EVM -5.89 dB (genie -5.92)
``acquire_r005_cold_bpsk``      0.05, L 512, BPSK 6 dB, -50 ppm                     202                         7 errors (genie 9), EVM -5.89 dB (genie -5.91)
``acquire_r010_cold_qpsk``      0.10, L 256, QPSK 6 dB, +50 ppm                     138                         176 errors (genie 173), EVM -5.82 dB (genie -5.85)
``acquire_r010_cold_bpsk``      0.10, L 256, BPSK 6 dB, -50 ppm                     138                         6 errors (genie 4), EVM -6.02 dB (genie -6.04)
``warm_r005_bpsk``              0.05, L 512, BPSK 6 dB, +50 ppm, gap                202, then 201 after return  no symbol lost across the gap
``warm_r005_qpsk``              0.05, L 512, QPSK 8.5 dB                            202, then 72 after return   no symbol lost across the gap
``warm_r005_8psk``              0.05, L 512, 8PSK 14 dB                             202, then 73 after return   no symbol lost across the gap
``warm_r010_bpsk``              0.10, L 256, BPSK 6 dB                              138, then 73 after return   no symbol lost across the gap
``warm_r010_qpsk``              0.10, L 256, QPSK 8.5 dB                            138, then 73 after return   no symbol lost across the gap
``warm_r010_8psk``              0.10, L 256, 8PSK 14 dB                             138, then 73 after return   no symbol lost across the gap
``warm_r020_bpsk_no_prior``     0.20, L 256, BPSK 6 dB, timing moved 3 samples,     138, then 137 after return  relock within 187 symbols (233 with the squared envelope)
                                no prior
``warm_r005_shifted``           0.05, L 512, QPSK 8.5 dB, timing moved 2 samples    202, then 201 after return  within the cold budget
``warm_r010_shifted``           0.10, L 256, QPSK 8.5 dB, timing moved 2 samples    138, then 137 after return  within the cold budget
``first_estimate_after_reset``  0.35, L 64, QPSK 13 dB, no restart after reset                                  first estimate within 0.002 samples of the float line
``rate_measured``               0.35, L 128, QPSK 20 dB, +50 ppm, span 512          slope at 1,145 symbols      rate 2.8 ppm off the clock after the slope
``rate_clamped``                as ``rate_measured``, clamp 20 ppm                                              rate at the clamp after the slope
``gap_limit``                   0.10, L 256, QPSK 8.5 dB, timing moved 2 samples,   137 after return            no held phase taken, stored rate loaded exactly
                                no prior, stored rate loaded
``squared_r005``                0.05, L 64, QPSK 6 dB, squared from reset                                       76 estimates on the squared line, 57 off the other
``squared_at_restart``          0.05, L 64, QPSK 6 dB, squared set mid-window                                   magnitude line until the restart, squared after it
``warm_r005_squared``           0.05, L 512, QPSK 8.5 dB, squared, gap              330, then 136 after return  no symbol lost across the gap
``warm_r010_squared``           0.10, L 256, QPSK 8.5 dB, squared, gap              170, then 73 after return   no symbol lost across the gap
``bandwidth_acquisition``       0.20, L 256, QPSK 10 dB, acquisition gear                                       B_L T 1.563e-2 (design 1.562e-2)
``bandwidth_tracking``          0.20, L 256, QPSK 10 dB, tracking gear                                          B_L T 1.255e-3 (design 1.255e-3)
``warm_rate_r005``              0.05, L 512, QPSK 8.5 dB, 20 returns                median 73, worst 136        20 of 20 within 256
``warm_rate_r010``              0.10, L 256, QPSK 8.5 dB, 20 returns                median 73, worst 73         20 of 20 within 256
``rate_cold_6db``               every roll-off, QPSK 6 dB, +50 ppm, 3 seeds each    106 to 266                  rate at the slope 1.1 to 12.1 ppm off (table below)
==============================  ==================================================  ==========================  =======================================================

The rows were recorded in commit ``19e2827``, except ``acquire_r035`` and
``first_estimate_after_reset`` (``8b549b4``), ``rate_measured`` and
``bandwidth_tracking`` (``7b54fa8``), ``rate_clamped`` (``44f84a5``),
``bandwidth_acquisition`` (``ce6005e``), ``warm_r020_bpsk_no_prior``
(``8dbc375``) and the four rows of the squared envelope (``0a39e85``).

The bandwidth targets fit a second-order model from the unwrapped estimate to
the tracker phase after each update, so they show that the implemented loop
is the designed one with its rounding. They do not exercise the window. Both
also fit the estimates against the 50 ppm ramp of the transmitted timing and
find a slope of 0.99.

The ``warm_rate`` targets repeat a return after a 300-symbol gap over 20
channel seeds and require every relock within 256 symbols. The two pipeline
stages of the magnitude in front of the symbol sums cost one symbol of lock
time at every roll-off. ``warm_r005_bpsk`` relocks on the third estimate,
because the held phase of that run is more than 1/4 sample off and the
tolerance follows the spread of the magnitude's estimates.

Two top-level tests of ``make test`` run the same roll-offs through the whole
block with QPSK. ``top::timing_cold_rolloff_005`` and ``_010`` lock cold at
6 dB after 1,460.25 and 1,459.25 symbols, against 2,048.
``top::timing_warm_rolloff_005`` and ``_010`` relock 100 ms after a
blockage, with the timing phase kept through the gap, after 182 and 185
symbols (182 and 183, and 185 and 184 on the two paths of the diversity
build), against 256. They were recorded in commit ``085102e``, and the commit
they ran on was not recorded.

``rate_cold_6db`` starts cold at Es/N0 6 dB, the lowest that the
specification names, with the recommended block lengths, a span of 2,048
symbols and a clamp of 64 ppm, and runs 6,400 symbols. It reads the rate
error against the channel's 50 ppm at the gear change (the cold lock), in the
cycle before the slope is loaded and in the cycle after, and as an RMS over
the last 1,024 symbols. It also reads the mean timing error over the 64
symbols around 512 symbols after the gear change. Every run must lock within
the cold budget and take its slope, and the rate after every slope must be
less than 50 ppm off, so that the slope is never worse than starting from
zero. It passes. The table was recorded in commit ``19e2827``.

========  ====  ===========  ==============  ==============  ==============  ==================  ============
roll-off  L     gear change  rate at gear    rate before     rate after      timing error 512    tracked rate
                (symbols)    change (ppm)    slope (ppm)     slope (ppm)     symbols after gear  at the end
                                                                             change (samples)    (ppm RMS)
========  ====  ===========  ==============  ==============  ==============  ==================  ============
0.05      512   202, 266,    +50 in each     +5.8, +8.5,     -3.2, -3.0,     +0.165, +0.082,     5.6, 5.2,
                202                          -1.7            -8.2            +0.156              2.8
0.10      256   138, 170,    +50 in each     +0.1, +27.1,    -1.9, -3.2,     +0.124, +0.034,     9.4, 7.4,
                138                          -22.4           -9.3            +0.100              12.3
0.20      256   138 in each  +50 in each     -13.7, +10.9,   -7.3, +1.6,     +0.076, +0.090,     14.4, 22.5,
                                             -16.0           -12.0           +0.237              9.6
0.35      128   106 in each  +50 in each     -23.9, +28.4,   -12.1, +1.1,    +0.085, -0.019,     44.4, 42.6,
                                             -25.3           -9.0            +0.128              30.1
========  ====  ===========  ==============  ==============  ==============  ==================  ============

The three seeds use the same symbols and noise at every roll-off, so the
columns are not independent across roll-offs. The slope lands at 4,553,
4,329, 4,329 and 4,217 symbols. It improves on the rate that the tracking
gear has learned by then in ten of the twelve runs, by 3 to 27 ppm, and is
worse by 6.5 and 1.8 ppm in the other two. The rate at the gear change and the
timing error 512 symbols later do not depend on the slope, which lands
thousands of symbols after both. The timing error 512 symbols after the gear
change reached 0.17 samples at roll-off 0.05 and 0.12 at 0.10. We have not
separated the share of the 50 ppm that the tracking gear starts with
from that of the estimate noise in these figures.

The tracking gear's own rate noise takes over once the slope is in. At
roll-off 0.35 (L = 128, so twice the tracking bandwidth of L = 256) the rate
wanders by 30 to 44 ppm RMS over the last 1,024 symbols, more than the slope
error it started from.

The reset value of PHASE_GAP takes 30 ppm as the worst tracked rate error,
which gives ``625 / 30`` or 20 ticks. The 30 ppm predates the cold slope, and
the runs above reach 44 ppm at roll-off 0.35, which would give 14 ticks.

Limits and open points
----------------------

- The specification names a squared-envelope estimator. At roll-off 0.05 and
  0.10 the estimator takes the magnitude instead, because with the squared
  envelope a return with no prior relocked after up to 330 symbols at
  1 Msym/s and QPSK 8.5 dB (``make reacquisition``), against the
  specification's 256. With the magnitude the same runs (seed 1) relocked
  after 170 to 173 symbols at 1 Msym/s, and after 185.75 symbols at
  100 Msym/s for the returns that were warm (recorded in commit
  ``cf411d2``). At 0.20 it takes the magnitude because BPSK returns at 6 dB
  locked after 264 to 302 symbols with the squared envelope (acquisition
  notes, Timeline to lock). This is a
  departure from the specification's estimator at those three roll-offs, and
  TIMING.squared selects the specification's estimator instead (see
  Estimator).
- With the squared envelope at 0.20, as TIMING.squared selects, a BPSK
  return at 6 dB with no held phase can still miss the budget, as
  ``warm_r020_bpsk_no_prior`` does with the field set.
- A cold line switches the roll-off set from 0.35 to the configured one
  without a timing restart, so at 0.05 to 0.20 the running window holds
  squared-envelope and magnitude segments together until it has slid past
  the switch. Eight times the magnitude exceeds ``|x|^2 / 2^14`` for every
  16-bit sample, so the magnitude's segments dominate. With the magnitude at
  0.20, ``make evm`` (RTL of ``4ae2d7f``) gave -60.1 and -62.7 dB in the
  first two 1,000-symbol blocks after lock and -71.3 to -75.3 dB in the
  others, against -72.2 dB at worst on ``acc051f``. We did not trace whether
  the switch is the cause.
- At L = 512 a segment is 64 symbols, so a return that does not agree with
  the held phase relocks on the third estimate, about 200 symbols after the
  return (``warm_r005_bpsk``, ``warm_r005_shifted``). At the reset L of 256
  the estimates are 32 symbols apart.
- The PHASE_GAP reset value (20 ticks) is below the GAP reset value (100
  ticks), so with both at reset every warm return restarts with no prior and
  relocks on consecutive estimates only. A gap up to
  GAP resumes in the tracking gear with no restart and trusts the held phase
  fully, although 100 ticks at 100 Msym/s and 30 ppm move it by 1.2 samples.
- The tracked rate error that sets the gap limit is the loop's own noise at
  6 dB, 8 to 44 ppm, far above the 0.1 ppm of the example under Restart
  after a gap. A
  rate averaged over seconds, such as a filtered copy in the offset store,
  would allow a gap limit of milliseconds, and is not built.
- After a gap that the held rate cannot bridge (a long gap at a high symbol
  rate), the held phase can be wrong by any amount and the restart takes as
  long as a cold acquisition, 201 symbols in ``warm_r005_shifted``.
- At L = 512 a cold lock needs two agreeing estimates of an expanding window,
  which come at 128 symbols at the earliest and took 202 to 266 symbols at
  6 to 10 dB (201 to 585 with the squared envelope).
- The tracking gear takes thousands of symbols to learn a 50 ppm rate from
  zero, and the cold slope replaces the rate only two spans after the first
  full window, so a gap soon after a cold start is bridged with a partly
  learned rate. A blockage in that time abandons the slope, and the rate is
  then learned by the loop alone. At roll-off 0.05 (L = 512) the phase lags
  meanwhile. In ``warm_r005_qpsk`` without the cold slope, the timing error
  over the 2,600 symbols from 64 symbols after the cold lock averaged +0.23
  samples (standard deviation 0.27) and the EVM was 0.76 dB worse than the
  genie receiver's (recorded in commit ``31a17d4``), so the warm tests score
  from one block after the cold lock. The held phase carries such a lag
  across a gap, because the restart weights keep it.
- Samples that never arrive during a gap (thinned valids) do not advance the
  tracker, which extrapolates per sample, not per unit of time.
- The controller allows the held phase only for a warm return within the
  gap limit, never for a cold search.
- An offset store entry that software wrote and the path never learned
  keeps rate 0, and a warm return onto it loads that rate.
