Carrier recovery and demapper
=============================

Each path turns interpolator symbols into corrected phases and then into Gray
bits with a reliability. ``bgl_carrier_rec`` converts every symbol to polar form
with a pipelined CORDIC and works in the phase domain from there on. A
feedforward M-th power estimate seeds a second-order decision-directed loop.
``bgl_demapper`` decides each symbol, forms its reliability and erasure, and
estimates Es/N0 per payload section with M2M4. Phases are 16 bits with
2*pi = 2^16 throughout.

The loop follows the Costas-type decision-directed loop with in-loop filter
and NCO of the reference receiver ("Recetor SDR para Comunicações DSRC",
sections 3.3.2 and 4.4.6). Here the phase detector is the phase itself taken
modulo 2*pi/M, and the NCO is a phase accumulator, so no sine table sits in the
loop.

CORDIC
------

``bgl_cordic`` is a vectoring CORDIC with one input per cycle and a latency of
12 cycles. It carries a user field of ``USER_WIDTH`` bits alongside the data.

- A vector in the left half plane is first turned by a quarter turn, so the
  16 micro-rotations converge for every input.
- Two micro-rotations share a pipeline stage, which is two adds in series on
  24-bit x and y (6 fraction bits) and a 23-bit angle (2*pi = 2^22).
- The gain 1/1.64676 is applied as the shift-add sum
  2^-1 + 2^-3 - 2^-6 - 2^-9 - 2^-13 - 2^-14 + 2^-16 - 2^-20 (within 2.3e-7)
  over two stages with 8 guard bits.
- Magnitude and phase are rounded through ``bgl_round_sat``. The phase is
  rounded to 17 bits and taken modulo 2^16.

The shifts inside the micro-rotations and the gain sum truncate below the
guard bits. These are internal to the algorithm and are not routed through
``bgl_round_sat``. Only the two output roundings are. Their effect is part of
the accuracy below, which the step-by-step model in the carrier testbench
reproduces bit for bit.

=========================  ===============================
Quantity                   Limit
=========================  ===============================
magnitude                  within 1 LSB of ``|v|``
phase, ``|v|`` >= 1024     within 1.5 LSB of ``atan2``
phase, ``|v|`` >= 256      within 4 LSB of ``atan2``
=========================  ===============================

Carrier recovery
----------------

Symbol entry
~~~~~~~~~~~~

Every symbol is tagged as it enters, and the tag travels through the CORDIC
with it. The tag holds the section, the modulation (M), the rotation step of
this symbol, the unconfirmed flag, the gear, and a freeze flag that is set by
``acq_crec_hold_i`` or by the symbol's own blocked bit.

Section descriptors wait in a four-entry FIFO. The head is applied to the
first symbol whose sequence number reaches its ``start_seq``
(``bgl_pkg::seq_reached``). A descriptor must be in the FIFO one cycle before
its start symbol arrives, descriptors must come in start order, and the FIFO
must not overflow. The checker asserts all three. It compares a new start with
the previous one only while that one is still ahead of the symbols, because
after missed unique words frame sync can send nothing for more than 32,768
symbols. A start sent later must lie beyond the last symbol, which keeps the
order. M follows the section:

==============  ==================================================
Section         M used by the seed, the loop and the lock detector
==============  ==================================================
SEC_HUNT        ``acq_crec_m_hunt_i``, read at every symbol
SEC_UW          the M of the symbol before the descriptor
SEC_HEADER      2
SEC_PAYLOAD     the descriptor's modulation (MOD_RSVD runs as 8PSK)
==============  ==================================================

The UW therefore runs with the payload's M, and an 8PSK slip of pi/4 is not
seen by an M = 8 loop, so it is still whole when frame sync measures the UW.

Frame sync sends MOD_RSVD when the payload's modulation is unknown, after a
missed UW in lock or a failed first Golay word. The tag then carries an
unknown-order flag from that descriptor through the SEC_UW section after it,
and a SEC_HEADER or SEC_HUNT descriptor clears it. The loop runs with M = 8
under the flag, because the nested grids make that error correct for every
modulation. The lock detector skips flagged symbols (see Lock detector).
The M is passed on to the demapper in ``carrier_symbol_t.modulation``.

The descriptor's rotation is added to the NCO phase at its start symbol, so
the corrected phase of this and every later symbol drops by rotation*pi/4 and
rotations accumulate. Because the NCO itself moves, the loop error and the
integrator see no step. A descriptor with ``confirm`` clears the unconfirmed
flag from its start symbol on. ``acq_crec_reseed_i`` sets unconfirmed from the
next symbol on, clears the integrator and restarts the seed. The flag is also
set by reset. A reseed drops an FCW step that comes with it or still waits for
its symbol, because the integrator that the step would correct is cleared.

Loop
~~~~

The NCO phase ``phi`` is 30 bits (2*pi = 2^30) and the integrator ``I`` is 32
bits in the same units per symbol. One symbol is four samples, so one LSB of
``I`` is 2^-32 cycles per sample, which is exactly an FCW unit, and
``crec_acq_integrator_o`` is the integrator register itself, and
``crec_fs_phase_o`` is ``round16(phi)``, the rounded NCO register, for frame
sync's walk rule. Both registers are written in the cycle in which
``crec_demap_valid_o`` presents the symbol that used them. For symbol n with
phase ``theta``:

.. code-block:: text

   psi     = theta - round16(phi)            corrected phase, to the demapper
   e       = psi modulo 2*pi/M, in [-pi/M, pi/M)  (the low 16 - log2 M bits)
   phi    += I - step + Kp * e
   I      += Ki * e - step

``Kp`` and ``Ki`` are ``mantissa * 2^-shift`` from ``carrier_cfg_t``, the
acquisition pair for ``acq_crec_gear_i`` = 0 and the tracking pair for 1. The
scaled products are rounded to the NCO LSB and saturated to +-2^30 (one cycle
per symbol), and so is the integrator. While a symbol is frozen (hold or
blocked) ``Kp * e`` and ``Ki * e`` are zero, so the NCO runs on at the held
integrator and the lock detector keeps its state.

A step pulsed on ``acq_crec_step_valid_i`` is taken by the next symbol that
enters. It is subtracted from that symbol's NCO increment and from the
integrator, so the total frequency (FCW plus integrator) is the same before
and after. The acquisition controller pulses it so that this symbol is the one
centred on the first sample derotated with the new FCW. Only one step may be
pending until its symbol reaches the loop, which the checker asserts.

The loop closes in three cycles, which the symbol spacing of three cycles
allows:

=====  =====================================================================
Stage  Work
=====  =====================================================================
1      ``psi`` (16-bit subtract), wrap by M, error times the 4-bit mantissas,
       and in parallel ``phi + I - step`` and ``I - step``
2      shift by the gain shifts, round and saturate (or the seed jump)
3      ``phi`` update and its 16-bit rounding, integrator update and
       saturation
=====  =====================================================================

Seed
~~~~

After a reseed the loop is idle and the NCO turns at the cleared integrator.
The seed then lets ``SEED_DELAY_SYMBOLS`` symbols pass (a parameter, 0 by
default and 24 in ``bgl_demod_path``). The acquisition controller moves the FCW
in the cycle of the reseed, and symbols built from samples derotated before the
move reach carrier recovery for up to 93 cycles after it at one sample per
cycle, so the delay keeps them out of the seed blocks. From the first clean
symbol after the delay on, two blocks of N = 2^seed_log2 symbols (N at most 32,
larger settings act as 32) are averaged:

- Each term is ``r * exp(j*M*psi)``. The multiply by M is a shift of ``psi``,
  and cosine and sine come from a 256-entry quarter-wave table read at
  midpoints, so a 10-bit phase is used.
- The block sum is scaled to 16 bits and its angle is taken by the same CORDIC
  in a cycle with no symbol. Symbols are three cycles apart, so the request
  waits at most one cycle.
- With block angles A0 and A1 of the M-th power, the block change is
  ``D = wrap(A1 - A0) / M`` and the rate is ``d = D / N``.
- Eight symbols after the last symbol of the second block, the NCO jumps by
  ``A1/M + D/2 + 8.5*d`` and the integrator by ``d`` (with D clamped in the
  warm form, below). That moves the NCO from the middle of the second block
  to the next symbol. The block angles are
  ready at most 24 cycles after the last block symbol, and the eight symbols
  take at least 24 cycles, which the checker asserts.

Two 16-symbol blocks of the fourth power give a rate that spreads by about
1.1e-3 Rs for QPSK at Es/N0 8.5 dB with ideal timing (NumPy, 200,000 trials),
against prediction errors of 2e-5 Rs or less at the returns of ``make
reacquisition`` (both recorded in commit ``bcb883d``), so after a warm start the rate is clamped to the prediction's
error bound (Cold and warm seed, below). ``warm_seed_rate`` checks both kinds
of reseed.

Frame sync is held by ``crec_fs_hold_o`` from reset and from a reseed until
the cycle after the next jump. The hold rises with the reseed, in the cycle
of the restart pulse that comes with every reseed, so frame sync sees one
restart. A UW taken before the jump would have its rotation measured against
the old NCO phase. Applied after the jump, that rotation would turn every
later symbol by the jump rounded to a multiple of pi/4, which is up to pi/4
at M = 4 and up to pi/2 at M = 2 (none at M = 8), a phase step that the
acquisition gear pulls in with a large swing of its integrator. A UW that
ends before the jump is therefore lost. The symbol that carries the jump and
the one before it are demodulated with the old phase and can still reach the
correlator after the hold falls. In a 64-symbol UW they move its angle by
less than 2 degrees.

Divisions by M and N are shifts of exact values, so the seed itself has no
rounding. The unambiguous rate is +-1/(2*M*N) cycles per symbol, for example
+-3.9e-3 for 8PSK with N = 16. A frozen symbol inside a block restarts the
seed with the next clean symbol. A seed attempt is numbered, so a block angle
of an abandoned attempt is dropped when it returns.

Cold and warm seed
~~~~~~~~~~~~~~~~~~

The reseed samples ``acq_crec_seed_warm_i``, which selects the form of the
seed until the next reseed. Both forms clear the integrator at the reseed and
take the same two blocks. They differ only in the rate d that the jump and
the integrator take:

=====  ===================================  ====================================
Form   ``acq_crec_seed_warm_i``             Rate d
=====  ===================================  ====================================
cold   0 (a cold line, a retry)             ``D / N`` as measured
warm   1 (a warm start)                     ``D / N`` with D clamped to +-N*B
=====  ===================================  ====================================

B is ``acq_crec_rate_bound_i``, the prediction's error bound in FCW units.
Those are the integrator's own units (see Loop), so the bound needs no
conversion. The clamp acts on the 16-bit change of the M-th power angle
between the blocks, ``A1 - A0``, whose LSB is a rate of 2^14 / (M*N) FCW
units. Its limit is

.. code-block:: text

   L = min(floor(B / 2^(14 - log2 N - log2 M)), 2^15 - 1)

so the clamped rate never exceeds B. The clamped change also feeds the
``D/2`` and ``8.5*d`` terms of the jump, so the warm jump takes the phase of
the second block and carries it to the jump at the clamped rate. The
integrator starts from zero, which leaves the total frequency at the
prediction held in the FCW, and the seed moves it by at most B. The bound is
read when the terms of the second block are in, so it must be held from the
warm start until the next reseed. A bound at or past the seed's range
(L = 2^15 - 1) leaves the rate in effect as in the cold form. The clamp is a
16-bit compare and select in the stage that already subtracts the block
angles, so the seed's latency and the apply point are those of the cold form.

After a warm start the prediction is good to about 1e-5 Rs. The seed's rate
from two blocks of the eighth power at Es/N0 14 dB is far worse. In the nine
seeds of ``warm_return_8psk_s<seed>`` that failed with the cold form (the
known-issues list at ``689dc76``), it left 3.5e-4 to 4.1e-3 Rs at the failing
returns, the larger errors where the block change wrapped at +-1/(2*M*N)
(recorded in commit ``ea9fc18``).
With a bound far below that spread the clamped rate is nearly always +-B,
which adds at most B to the prediction's error. We keep the
seed's rate inside the bound rather than dropping it, because the bound grows
with the entry's age, and where it exceeds the seed's spread (an old entry, a
strong signal) the seed's rate is the better estimate. No run has measured
such a case.

Gains and noise bandwidth
~~~~~~~~~~~~~~~~~~~~~~~~~

The detector slope S falls with Es/N0, so each design bandwidth is stated at
one operating point, QPSK at Es/N0 = 10 dB, where S = 0.974 and the detector
output variance is 0.0524 rad^2. ``B_L*T`` is one-sided, per symbol, and is
computed from the impulse response of the loop equations above with the
gains multiplied by S.

===========  ============  ============  ==================  ==============
Gear         Kp            Ki            B_L*T at S = 0.974  B_L*T at S = 1
===========  ============  ============  ==================  ==============
acquisition  14 * 2^-8     12 * 2^-13    0.0206              0.0209
tracking     14 * 2^-10    12 * 2^-17    0.00504             0.00513
===========  ============  ============  ==================  ==============

Both gears have a damping of 0.70 at the design point. Elsewhere the bandwidth
moves with the slope:

==============  =====  ==============  =============
Point           S      acquisition     tracking
==============  =====  ==============  =============
BPSK, 6 dB      0.981  0.0207          0.00506
QPSK, 6 dB      0.656  0.0160          0.00394
8PSK, 13.5 dB   0.852  0.0188          0.00461
8PSK, 15 dB     0.954  0.0203          0.00497
==============  =====  ==============  =============

As register values (mantissa in [8:5], shift in [4:0] of each 9-bit gain)
these are 0x018D01C8 for the acquisition gear and 0x019101CA for the tracking
gear.

Gear change
~~~~~~~~~~~

The acquisition controller asks for the tracking gear on ``acq_crec_gear_i``
once the loop's lock detector asserts. The loop takes it only once its settle
windows show that it has settled, runs in the acquisition gear until then, and
gives it back when the windows show that it is not tracking:

- A settle window is 32 loop symbols (frozen symbols and symbols with the
  unknown-order flag do not count), counted from the reseed on. It covers
  the same symbols as the lock window and ends three cycles before it, except
  after ``acq_crec_lock_clear_i``, which restarts the lock window only.
- A window is near when its sum of ``M*e`` lies within +-2^17 in 16-bit phase
  units (a mean within +-pi/8), and far when the sum lies beyond +-2^18 (a
  mean beyond +-pi/4).
- A window is settled when it and the two windows before it since the reseed
  are near and the sum of ``M*e`` over the three lies within +-2^16, that is
  +-2*pi (a mean within +-pi/48 over 96 symbols).
- The verdict of a window holds until the next window ends, and a reseed
  clears it with the window history. A request that rises after a settled
  window takes the gear at once, otherwise the gear waits for the next
  settled window.
- The gear taken is given back at the end of a far window that follows a far
  window, and dropped when ``acq_crec_gear_i`` falls or at a reseed. The
  request stays up, so the gear is taken again at the next settled window.
- The gains are chosen as a symbol leaves the CORDIC for the loop, so the
  symbol after the deciding window is the first in the new gear.

We need this because a lock window passes the threshold while the acquisition
gear is still pulling in. At 2e-3 Rs from the carrier the acquisition gear
holds ``M*e`` near 50 degrees for QPSK, and ``cos(M*e)`` still averages about
0.6 without noise and about 0.33 at 8.5 dB, above the threshold of 0.25. The
tracking gear has a quarter of the proportional gain, so taking it there moves
the phase error to the edge of the detector, and the loop slips through the
following bursts instead of pulling in.

The statistic is the integrator's own motion. From the loop equations the
sum of ``e`` over a window is the integrator's change over it divided by Ki,
and while the acquisition gear pulls in from a remaining frequency f (cycles
per symbol) the mean of ``M*e`` is 2*pi*M*f/Kp. The limits in frequency terms
are these:

- The near limit, a mean of pi/8, is f = Kp/(16 M), about 8.6e-4 Rs for QPSK
  with the design gains, and the far limit, pi/4, about 1.7e-3 Rs.
- The span limit of 2*pi over 96 symbols is an integrator move of Ki/M cycles
  per symbol over the three windows (3.7e-4 Rs for QPSK).
- The near limit rejects a span whose mean is small only because the loop
  slips through it slowly. A loop that slips less than about once a window
  swings past pi/8 within single windows, although its ``M*e`` wraps and
  averages near zero over a span. A loop that slips faster has small window
  means and is rejected by the span limit and the lock detector instead.

At the lowest Es/N0 of each modulation the detector noise makes one window a
poor witness. A per-symbol ``M*e`` there has a standard deviation near 1 rad,
so a 32-symbol mean spreads by about pi/16 on a loop that sits on the carrier.
A floating-point model of the loop equations with the design gains and ideal
timing gave these figures for the acquisition gear on the carrier (20,000
loops, 52 windows each). They and the figures below are recorded in commit
``7597457``.

==============  ====================  ===============  ==================  ================
Point           std of a window mean  window within    std of the 96-      settled verdict
                                      pi/16            symbol sum
==============  ====================  ===============  ==================  ================
BPSK, 6 dB      0.109 rad             93 %             3.6 rad             92 %
QPSK, 8.5 dB    0.159 rad             78 %             5.4 rad             74 %
8PSK, 14 dB     0.166 rad             76 %             5.6 rad             71 %
==============  ====================  ===============  ==================  ================

The model also ran the whole take, with the loop started f0 off the carrier
and a phase error of 0.1 rad rms, lock entered on one window above 0.25, and
the gear asked for at lock (10,000 loops per row, 448 symbols each). Taken
with the acquisition gear's mean error, the tracking gear pulled in without a
slip from M*f of 3e-3 at all three points (BPSK up to 4e-3), while from 4e-3
some QPSK and 8PSK loops slipped (QPSK 1e-3 Rs 0.5 %, 8PSK 5e-4 Rs 1.3 %) and
from 6e-3 nearly all of them, so a take with M*f beyond 4e-3 counts as false. The table gives the share of loops
taken with M*f beyond 2e-3 and 4e-3, and the share that slipped, for a single
window within pi/16 against the rule above:

==============  =========  ========================  ========================  =======================
Point           M*f0       one window                three windows             median take window
                           (> 2e-3, > 4e-3, slips)   (> 2e-3, > 4e-3, slips)   (one, three)
==============  =========  ========================  ========================  =======================
BPSK, 6 dB      0          1e-4, 0, 0                0, 0, 0                   1st, 3rd
BPSK, 6 dB      4e-3       0.42, 0.015, 0            0, 0, 0                   2nd, 5th
BPSK, 6 dB      8e-3       0.013, 0.010, 4e-4        0, 0, 0                   3rd, 5th
QPSK, 8.5 dB    0          0.022, 1e-4, 0            3e-4, 0, 0                1st, 3rd
QPSK, 8.5 dB    4e-3       0.49, 0.11, 0.008         0.0045, 0, 0              2nd, 5th
QPSK, 8.5 dB    8e-3       0.15, 0.12, 0.083         0.003, 0, 1e-4            3rd, 6th
8PSK, 14 dB     0          0.13, 0.009, 0.002        0.002, 0, 4e-4            2nd, 3rd
8PSK, 14 dB     4e-3       0.43, 0.15, 0.022         0.007, 0, 7e-4            2nd, 5th
8PSK, 14 dB     8e-3       0.26, 0.22, 0.18          0.004, 3e-4, 0.003        3rd, 6th
==============  =========  ========================  ========================  =======================

The three 8PSK takes beyond 4e-3 in the last row were loops that had slipped
in the acquisition gear before the take. The rule costs at least two windows
against the single window. After a reseed the lock detector can enter lock on
the first window after the seed jump, and the gear then comes at the end of
the third window at the earliest, 64 symbols after the lock. The lock itself
does not depend on the gear.

The give-back needs two far windows in a row, because one can come from
noise or a phase step. In the tracking gear on the carrier the model saw no
pair of far windows in 2,000,000 windows at any of the three points. A
noise-free loop in the tracking gear with M*f = 4e-3 reads window means of
1.3, 4.0, 5.5 and 6.0 times pi/16 and gives the gear back at the fourth
window, while at M*f = 2e-3 the means peak at 3.0 times pi/16 and the
tracking gear pulls the error in itself. A noise-free phase step of 0.05 cycle
reads 4.5 and then 3.2 times pi/16 for QPSK and keeps the gear.

Lock detector
~~~~~~~~~~~~~

The detector (``bgl_crec_lock``) works on ``cos(M*psi) = cos(M*e)``, read
from the seed's cosine table, so one threshold serves every M. It sums
windows of 32 symbols (frozen symbols do not count) from the seed jump on
and compares each sum with ``lock_threshold * 32``, the threshold being
signed Q1.15. A window at or above it is a window above threshold.

Symbols with the unknown-order flag do not count either, and the window sum
and run are kept across them. We hold the detector there because cos(8*e)
on a BPSK or QPSK signal multiplies the phase noise by 8 or 4. At BPSK 6 dB
it averages close to zero, so with the M = 8 term the detector left lock in
most payloads that followed a blocked UW, and the path restarted and lost the
next UW or header as well. A modulation change hidden by the lost header is
then seen only at the next UW and header, not by the detector.

Lock is entered after ``lock_enter`` consecutive windows above threshold and
left after ``lock_leave`` consecutive windows below it. A setting of 0 acts
as 1, and the register resets to enter 1 and leave 8. The run of windows
starts again at every change of lock. ``crec_acq_lock_o`` changes only at the
end of a window, and a reseed, any seed state other than tracking or
``acq_crec_lock_clear_i`` clears the lock, the run and the window sum. The
acquisition controller raises ``acq_crec_lock_clear_i`` during a warm search
while the loop lies outside the searched window. We suggest a threshold of
0x2000 (0.25). A single window at Es/N0 6 dB falls below it for QPSK about one time
in six, which is why the detector leaves lock only after several windows:

=============  ===================
Point          mean of cos(M*e)
=============  ===================
BPSK, 6 dB     0.75
QPSK, 6 dB     0.36
QPSK, 10 dB    0.66
8PSK, 13.5 dB  0.49
no carrier     0
=============  ===================

The detector also keeps the verdicts of its last 8 windows, cleared with the
lock. ``crec_acq_steady_o`` is asserted while lock is asserted and at least 6
of those 8 windows were above threshold. The acquisition controller holds a
line only on a steady lock (see the line timer in the acquisition notes). On
noise a window passes about one time in 45, so six of eight is out of reach,
while on a QPSK carrier at 6 dB about four windows in five pass. Steady lock does not tell a wrong
line of an eighth-power search from the carrier, which is the job of the line
check. The carrier testbench test ``lock_steady`` checks the rule at every
window and measured, from symbol 1,000 on with the setup of the rate runs
below:

=======================  ===  ================  ==================  =======================
Case                     M    seeds x symbols   windows steady      first steady, symbols
=======================  ===  ================  ==================  =======================
QPSK, 6 dB               4    4 x 4,000         89 % of 376         268 to 396
noise only               4    4 x 6,000         none of 628         never
noise only               8    4 x 6,000         none of 628         never
8PSK, 14 dB, Rs/8 off    8    2 x 6,000         39 % of 314         300 and 492
=======================  ===  ================  ==================  =======================

Missed-lock and false-lock rates were measured in the carrier testbench
(``dv/tests/carrier``) by the targets ``lock_missed_default``,
``lock_missed_leave8`` and ``lock_false_rates`` (``make targets``), with the
design gains and threshold 0x2000. Each run reseeds at its first symbol with
the M given below, moves to the tracking gear at symbol 600 when a signal is
present, and counts the windows that end from symbol 1,000 on. A window is
missed when lock drops in it. The 8PSK rows pass RRC 0.20 shaping and the
matched filter, so the wrong line (the carrier Rs/8 off, as an eighth-power
search can pick it) carries the filter's loss. The runs of one case use the
same symbols for every setting. The figures were recorded in commit
``b701fb5``.

Missed lock, locked loop, enter 1:

======================  ===  ================  =======  =====  ===============  =========================
Case                    M    seeds x symbols   windows  leave  windows below    lock drops
======================  ===  ================  =======  =====  ===============  =========================
QPSK, 6 dB              4    8 x 20,000        4,752    4      18.0 %           2 (4.2e-4 per window)
QPSK, 6 dB              4    8 x 20,000        4,752    8      18.0 %           0
BPSK, 6 dB              2    8 x 20,000        4,752    4      none             0
8PSK, 14 dB             8    4 x 15,000        1,752    4      0.8 %            0
======================  ===  ================  =======  =====  ===============  =========================

False lock, leave 4 (share of the windows with lock asserted, and lock
entries):

=======================  ===  ================  =======  =============  =====================  =====================
Case                     M    seeds x symbols   windows  windows above  enter 1                enter 2
=======================  ===  ================  =======  =============  =====================  =====================
noise only               4    4 x 15,000        1,752    2.0 %          7.9 %, 33 entries      0, no entry
noise only               8    4 x 15,000        1,752    2.3 %          8.9 %, 36 entries      0.5 %, 2 entries
8PSK, 14 dB, Rs/8 off    8    4 x 15,000        1,752    66 %           99.1 %, 12 entries     97.1 %, 11 entries
=======================  ===  ================  =======  =============  =====================  =====================

``lock_missed_default`` requires no drop at the register reset counts. With
leave 4 a QPSK loop at 6 dB dropped lock about once in 2,400 windows (76,000
symbols), because a single window falls below 0.25 about one time in six. With
leave 8 no drop was seen over the same runs, so the register resets to leave 8,
and ``lock_missed_default`` passes at enter 1 and leave 8 for all three cases
of the missed-lock table. The false-lock figures have no target and are
reported only.

Decisions for the DC loop
~~~~~~~~~~~~~~~~~~~~~~~~~

The DC loop of ingest needs each decided symbol's direction (front-end notes,
DC removal). For every symbol that enters the loop, is not frozen (blocked or
held) and finds ``crec_acq_lock_o`` high, ``crec_ingest_decision_valid_o``
pulses one cycle after stage 1 with

.. code-block:: text

   crec_ingest_decision_phase_o = theta - e

the CORDIC phase less the loop error. That is ``round16(phi)`` plus the UW
rotation plus the decided point ``psi - e``, so the value lies on the 8PSK grid
of the loop's NCO and does not depend on which of the M points the loop has
taken as zero. A point of the current slicer is a point of every constellation,
because the constellations are nested. Nothing marks the demapper's
reliability erasures, and those symbols are sent as well.

Demapper
--------

Decisions and reliability
~~~~~~~~~~~~~~~~~~~~~~~~~

The point index is ``psi`` rounded to a multiple of 2*pi/M, because every
constellation has a point at phase 0. Its Gray label is ``index ^ (index >>
1)``, which gives the maps of the framing, and is left-aligned in ``bits``.
The angle e to the decided point is the low bits of ``psi`` taken as signed,
and the euclidean distance to the nearest decision boundary is
``d = r * sin(pi/M - |e|)``.

The reliability is the log-likelihood ratio of the decision against the
nearest point across that boundary. With amplitude A and noise variance
sigma^2 per dimension, both points lie ``A sin(pi/M)`` from the boundary, so

.. code-block:: text

   LLR = 2 d A sin(pi/M) / sigma^2 = d * sin(pi/M) * w,   w = 2 A / sigma^2

The weight w is the path's own, from the running estimate below. The AGC
scales d and A together and sigma^2 by the square, so the LLR does not depend
on the AGC level, and the LLRs of two paths can be compared as they are.

The reliability code is ``128 + 8 log2(LLR)``, rounded half to even and
saturated to 0 to 255, so one code step is 1/8 of a doubling (0.38 dB) and
code 128 is an LLR of 1. It spans LLRs from 2^-16 to 2^15.9, which no symbol
of a signal between 0 and 40 dB leaves. The sum is formed in log2 in Q.11:

.. code-block:: text

   log2 LLR = log2 r - L[s] + S[M] + W

- ``log2 r`` comes from the leading one of the 16-bit magnitude and the
  256-entry table ``log2(1 + (k + 0.5)/256)`` in Q0.11 that the Es/N0 unit
  uses.
- ``L[s] = -log2 sin((s + 0.5) pi/512)`` in Q4.11 is a generated table
  (``bgl_demap_logsin_rom``), read at the same index s as the quarter-wave
  table, that is the distance in pi/512 steps with s = 255 from a quarter turn
  up.
- ``S[M] = log2 sin(pi/M)`` is 0, -1024 and -2839 for BPSK, QPSK and 8PSK.
- W is the log2 weight in Q.11 (below).

A zero magnitude has no logarithm and gives code 0, which counts as a
saturation. A symbol is erased when it is blocked, unconfirmed, or its
reliability code is below ``erase_threshold``, so the threshold is a bound on
the weighted LLR, 2^((T - 128)/8), the same in both builds and for every
modulation. The reset value 0 erases nothing for reliability.

Running estimate and weight
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bgl_demap_quality`` keeps two leaky sums over the symbols that are not
blocked, of every section:

.. code-block:: text

   a = round(r cos|e| / 2^15)        amplitude along the decided point, 16 bits
   q = round(r sin|e| / 2^15)        decision error across it, 16 bits
   p = round(q^2 / 2^8)              24 bits
   SA += a - round(SA / 64)          22 bits
   SE += p - round(SE / 64)          30 bits

with cos and sin from the quarter-wave table at ``|e|`` in pi/512 steps (255
from a quarter turn up). Every rounding is half to even. The first 64 symbols
after a restart are summed without the leak, so a filled sum is 64 times the
mean from the start and the estimate needs no divide to settle. Then
``A = SA/64`` and ``sigma^2 = 4 SE``, and with ``log2`` of the two sums from
the leading one and the same log2 table (a zero sum is read as 1):

.. code-block:: text

   W       = log2 SA - log2 SE - 7                  log2 of 2 A / sigma^2
   quality = 2 log2 SA - log2 SE - 15               log2 of A^2 / (2 sigma^2)

``quality`` is rounded half to even to Q4.4 and saturated to 0 to 255, so
``demap_fs_symbol_o.quality`` reads the short-window Es/N0 from 0 to 48 dB,
16 codes per doubling. A value below 0 dB (noise alone) or above 48 dB
saturates and counts.

``quality_valid`` is set once 64 symbols have been summed since the last
restart. Until then the quality reads 0 and W is the neutral weight -15584
(Q.11), the weight of a signal at Es/N0 of 10 dB whose symbols have magnitude
8192, the AGC's reset target.

A restart is a pulse of ``acq_demap_restart_i``, which the path drives with
every timing restart and every carrier reseed of the acquisition controller.
It clears the sums and the count and makes the weight neutral. Blocked symbols
leave the sums, the count and the weight as they are, so a gap that ends
without a restart resumes with the estimate from before it. Symbols that had
already entered carrier recovery when the pulse came (at most five) are still
summed after it.

The estimate is formed in a pipeline of ten cycles after the log-distance
stage, so the demapper keeps the results of the last four symbols in four
slots. Symbol n writes slot ``n mod 4`` and reads it before that write, so
every symbol is weighted with the estimate after the symbol four before it,
whatever the spacing. For verification, with the symbol presented at the
demapper input in cycle k and the restart pulse in cycle t:

- A symbol with k <= t - 7 is summed before the clear, one with k = t - 6 is
  dropped, and one with k >= t - 5 is summed after it.
- A symbol with k >= t - 1 reads the neutral weight, quality 0 and
  ``quality_valid`` 0, and so does every later one until the results of
  symbols summed after the clear are in.

The estimate is decision-directed, so at low Es/N0 the wrapped decisions bias
sigma^2 low and the quality high (for QPSK noise alone reads about 2 dB, for
8PSK about 9 dB, figures that no make target measures). At the working points
of the paths the bias is a few tenths of a dB.

M2M4 Es/N0
~~~~~~~~~~

Over the non-blocked symbols of each SEC_PAYLOAD section the demapper sums
``p = round(r^2 / 2^15)`` (16 bits) and ``p^2``, and counts symbols up to
32767. The first symbol of any other section ends the section. For a constant
envelope with complex Gaussian noise

.. code-block:: text

   Es/N0 = Q / (S2 - Q),   Q = sqrt(2*S2^2 - N*S4)

so the count cancels and no divide is needed. ``bgl_demap_esn0`` works it out
serially:

1. S2, S4 and ``N * b`` are normalized by a leading-zero count and a shift to
   mantissas a, b and c in [2^14, 2^15] with exponents.
2. ``X = 2*a^2 - c*2^u`` with u from the exponents. c*2^u is rounded when u
   is negative and saturates for u above 16.
3. A restoring square root, one bit per cycle for 18 cycles, gives
   ``q = sqrt(X)`` rounded to 16 bits.
4. ``log2(q) - log2(a - q)`` comes from the leading one and a 256-entry table
   of ``log2(1 + (k + 0.5)/256)`` in Q0.11.
5. The difference times 10*log10(2)*256 (12330 / 2^15 per Q.11 step) is
   rounded to ``demap_fs_esn0_o`` in dB*256.

A section with no symbols or with ``X <= 0`` gives -32768, and one with
``a - q <= 0`` gives +32767. ``demap_fs_esn0_valid_o`` pulses 45 cycles after
the first symbol of the next section enters the demapper, or earlier for the
two limits, and the next section must not end before that (the checker
asserts it). The chain is within 0.05 dB of the floating-point M2M4 on the same magnitudes. The statistical spread
of M2M4 itself is about 0.2 dB over 2,048 symbols.

Latency and rates
-----------------

=============================================  ========
Path                                           Cycles
=============================================  ========
CORDIC, input to output                        12
``symbol_valid_i`` to ``crec_demap_valid_o``   14
demapper, input to ``demap_fs_valid_o``        4
running estimate, input to its slot            12
symbol in to demapped symbol out               18
loop closure                                   3
next section's first symbol to the estimate    45 at most
=============================================  ========

Both units take one symbol every three cycles or slower.

Saturation flags
----------------

=====  ======================================  ====================================
Bit    ``bgl_carrier_rec``                     ``bgl_demapper``
=====  ======================================  ====================================
0      CORDIC output rounding                  reliability code (LLR below 2^-16 or
                                               above 2^15.9, or a zero magnitude),
                                               not blocked
1      gain products                           r^2 / 2^15 above 65535
2      integrator or NCO rounding              Es/N0 sequence
3      seed terms and block averages           quality code (below 0 dB or above
                                               48 dB, filled, not blocked), and
                                               the projections, energy and
                                               leaks, which cannot saturate
=====  ======================================  ====================================

Verification
------------

The testbench (``dv/tests/carrier``) drives symbol streams made with NumPy
into ``bgl_carrier_rec`` and ``bgl_demapper`` joined as in the path, with the
bench in the role of frame sync and the acquisition controller. Its
floating-point and step-by-step models are in ``carrier_model.py``. Every run
has the checkers bound, a fixed seed and a cycle watchdog.

=======================  ===================================================
Test                     Checks
=======================  ===================================================
cordic_accuracy          CORDIC bit exact against its model, limits above,
                         latency and user field, at one vector per cycle
lock_bpsk, lock_qpsk,    lock within 256 symbols at 10, 14 and 20 dB with
lock_8psk                offsets of 2.5e-3, -3e-3 and 1.5e-3 cycles per
                         symbol. Decisions up to the M-fold ambiguity within
                         four times the theoretical symbol errors, integrator
                         within 2e-4 of the offset, bits, reliability and
                         quality against the model, latency 18
hunt_order               8PSK locks with M = 8 and never with M = 4
warm_seed                8PSK at 30 dB with offsets of +-1.5e-3 and 2e-4
                         cycles per symbol and bounds of 2e-5, 9.8e-4 and
                         0 cycles per symbol. It checks the warm integrator
                         after the seed within the bound, the seed's own rate
                         inside it and the limit past it, the phase after
                         the jump against the model, and the cold form on
                         the same symbols at the seed's rate whatever the
                         bound
sections                 M and section per symbol across a sequence wrap
rotation_exact           a rotation with confirm fixes QPSK and 8PSK exactly
                         from its start symbol, with erasure until then only
step_compensation        integrator moves by the step within 0.2 %, no phase
                         transient, and a transient without the step
hold_and_blocked         integrator frozen, lock kept, decisions right after
slip_through_uw          pi/4 slip stays whole through the UW (M = 8), where
                         M = 2 would pull it back
esn0_m2m4                6, 10 and 15 dB within 0.6 dB of the channel and
                         0.05 dB of float M2M4, bit exact against the model,
                         blocked symbols left out, empty section
loop_response            noise-free phase steps follow the design response
                         within 1 % in both gears
reset_midstream          nothing of the symbols in flight comes out, relock
lock_hysteresis          lock follows the window verdicts by the enter and
                         leave counts, for (1, 4), (3, 2), (0, 0), (2, 15)
lock_unknown_order       no window ends and lock stays over 600 noise
                         symbols of a MOD_RSVD payload and the UW after it,
                         and windows resume with the header
weight_restart           a restart mid-stream, then neutral weight and no valid
                         estimate from the pulse until 64 symbols are
                         summed, refilled quality within 1 dB of the channel
weight_fill              blocked symbols left out of the fill, valid four
                         symbols after the 64th unblocked one, neutral
                         weight within one code of floating point before it
weight_code_change       QPSK then 8PSK under one descriptor, where the estimate
                         carries over, within 1 dB on both sides
weight_fade              a 6 dB fade without a blocked tag, with quality 6 dB
                         lower within 1.5 dB, reliability 12 to 20 codes
                         lower, back after the fade
warm_seed_rate           QPSK at 8.5 dB, 1e-5 cycles per symbol off, eight
                         warm reseeds. The integrator leaves zero by at most
                         one loop step (2e-4), the loop locks within 256
                         symbols, and a cold reseed of the same symbols takes the block
                         rate (-1.75e-3 there)
gear_take_settled        a warm reseed that leaves the loop to pull in with
                         the gear asked for from the start, QPSK at 8.5 dB
                         1.9e-3 off (8 seeds) and 8PSK at 14 dB 1e-3 off
                         (24 seeds). The gear follows the settle rule and is
                         taken with M times the integrator's error within
                         2e-3
gear_give_back           QPSK at 8.5 dB in the tracking gear, whose carrier
                         then moves by 1.5e-3. The gear is held before the
                         move, given back within 160 symbols of it, and
                         taken again with M times the error within 2e-3
gear_hold_lowest         BPSK at 6 dB, QPSK at 8.5 dB and 8PSK at 14 dB on
                         the carrier. The gear is taken within 400 symbols
                         of the request and kept over 5,000 symbols
frame_sync_hold          ``crec_fs_hold_o`` high out of reset and in the
                         cycle of every reseed, rising only with a reseed,
                         and falling exactly one cycle after each seed jump,
                         over cold and warm reseeds, a blocked symbol that
                         restarts the seed and a reseed that overtakes the
                         seed before it
=======================  ===================================================

The noise bandwidths are measured by ``make targets``
(``bandwidth_acquisition`` and ``bandwidth_tracking``). They run QPSK at 10 dB
with a 1e-3 offset in one gear, take the variance of the NCO phase against the
channel phase, and divide by ``2 * variance_e / S^2`` with S and the detector
variance from a separate Monte-Carlo run of the detector. The target is within
10 % of the design value. The figures were recorded in commit ``cd85e3c``.

=============  =========  =========  =======  =======
Gear           symbols    measured   design   ratio
=============  =========  =========  =======  =======
acquisition    150,000    0.02032    0.02055  0.989
tracking       400,000    0.00504    0.00503  1.002
=============  =========  =========  =======  =======

Weaknesses
----------

- The running estimate is decision-directed, so below about 3 dB (QPSK) or
  9 dB (8PSK) it reads high, and a path in such a state gets more weight than
  its decisions deserve. These levels were not measured by a make target.
- The weight before the estimate fills assumes 10 dB at magnitude 8192. A path
  far from that (a changed AGC target, or a much weaker signal) is misjudged
  for those symbols, which are nearly always unconfirmed and erased anyway.
- With enter 1 noise holds a false lock in about 8 % of the windows. The
  reset leave count of 8 keeps a QPSK loop at 6 dB locked in the runs above,
  at the cost of 128 more symbols than leave 4 to notice a real loss. Enter 2
  cuts the false lock on noise to 0.5 % of the windows or less, but it takes a
  second 32-symbol lock window, which the reacquisition timeline does not
  budget.
- The acquisition controller sees the gear it asks for, not the gear taken,
  so the offset store can learn from the integrator while the loop still
  runs in the acquisition gear, before a take or after a give-back.
- The detector cannot reject the wrong line of an eighth-power search. With
  M = 8 a carrier Rs/8 off turns every symbol by exactly 2*pi/8, which the
  detector does not see, and only the matched filter's loss lowers the
  metric. At 14 dB the leave count keeps that lock up almost all the time,
  so the unique word is what rejects the line.
- A rotation descriptor during a seed block disturbs the seed, because the
  seed works on the corrected phase.
- The seed range is +-1/(2*M*N) cycles per symbol. A larger residual after
  the frequency search leaves a frequency error that only the acquisition gear
  can pull in.
- In the warm form a prediction error larger than the bound is left to the
  loop, which starts from the prediction. At M = 8 and Es/N0 14 dB the
  acquisition gear takes one or two lock windows to pull in an error near
  1e-3 Rs, and a warm return with such an error can miss the 256-symbol
  budget.
- The stage contents follow the budget of one multiply or two adds. The unit
  run of ``make synth`` on ``15898d7`` gave ``bgl_carrier_rec`` +716 ps of
  slack before layout (implementation notes, Results). An earlier unit run
  put its worst path in loop stage 2 (gain shift, rounding and saturation),
  with +709 ps (recorded in commit ``3211afb``). Neither unit has been laid
  out.
- The floating-point receiver of ``dv/model`` sums the running Es/N0
  estimate over payload symbols only, while the specification and the design
  sum every unblocked symbol, the unique word and header included. Only
  ``model::test_blind_receiver_decodes_stream`` uses that receiver, with no
  erasure threshold. The bit-exact demapper model that the weight tests use
  follows the specification.

Measured results
----------------

.. list-table:: Whole-chain figures
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Make target
   * - EVM of the symbol outputs against the floating-point receiver fed the
       same samples, QPSK at Es/N0 30 dB
     - -40 dB or better
     - -67.35 dB with the carrier at the window edge, -63.11 dB with the
       carrier at -3e-5 Rs, where the DC decision steps run (``aefa08a``)
     - ``make evm``
   * - implementation loss at a symbol error rate of 1e-2, QPSK
     - 0.5 dB
     - 0.078 dB (``8c3bd62``)
     - ``make implementation-loss``
   * - implementation loss at a symbol error rate of 1e-2, 8PSK
     - 0.5 dB
     - 0.205 dB (``8c3bd62``)
     - ``make implementation-loss``

The three figures were measured after the timing rate change and before the
likelihood weight and the verdict rules, and their commit was not recorded.
The carrier loop bandwidths under Verification and the derotator spur were
not measured again after those changes either.

From the first payload byte after a reset or a restart, the weight must come
from the filled estimate. In each first burst,
``top::first_burst_weight_erasure`` (``make test``, single-path) erased 0 of
16 bytes at 30 dB with DEMAP 184, and
``diversity/top::first_burst_weight_selection`` took 0 of 16 bytes from the
7 dB path against a 12 dB path. Both are within the model's range. Their
commit was not recorded.
