Frame sync and header
=====================

Frame sync takes the demapped symbols of one path, finds the unique word
(UW), decodes the header, tells carrier recovery which section each symbol
belongs to, and turns the payload into the burst token stream for the
deinterleaver. It is ``bgl_frame_sync`` with these submodules.

======================  ======================================================
Submodule               Contents
======================  ======================================================
``bgl_uw_corr``         non-coherent UW correlator, threshold and peak pick
``bgl_frame_header``    header collection, ``bgl_golay_dec``, CRC, validity
                        and the open frame
``bgl_frame_payload``   descrambler, byte packing and the start, byte, end
                        and abort tokens
``bgl_frame_lock``      lock control, UW windows, the flywheel and the
                        verdict and missing-burst tokens
``bgl_frame_desc``      descriptor requests and their sending in start order
``bgl_frame_tokens``    queue that merges payload and control tokens
======================  ======================================================

The input register, the delay line, the reports and the events sit in
``bgl_frame_sync`` itself. Symbols arrive at least three cycles apart with
sequence numbers that increase by one, and nothing in the unit stalls.

.. list-table:: bgl_frame_sync ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cfg_i``
     - in
     - ``frame_cfg_t``
     - UW threshold and miss limit (register ``FRAME``), verdict quality
       per modulation and walk limit (register ``VERDICT``)
   * - ``symbol_valid_i``, ``symbol_i``
     - in
     - ``demap_symbol_t``
     - demapped symbols with the short-window Es/N0 (``quality``,
       ``quality_valid``)
   * - ``esn0_valid_i``, ``esn0_i``
     - in
     - 16 bits
     - Es/N0 of the payload section that just ended
   * - ``acq_fs_restart_i``
     - in
     - 1
     - restart pulse from the acquisition controller
   * - ``acq_fs_hold_i``
     - in
     - 1
     - path idle or carrier seed pending (see Idle hold), a level
   * - ``crec_fs_valid_i``, ``crec_fs_phase_i``, ``crec_fs_integrator_i``
     - in
     - 1, ``phase_t``, 32
     - carrier recovery's symbol valid, rounded NCO register and loop
       integrator, live, for the walk rule
   * - ``fs_crec_desc_valid_o``, ``fs_crec_desc_o``
     - out
     - ``section_desc_t``
     - section descriptors to carrier recovery
   * - ``fs_tok_valid_o``, ``fs_tok_o``
     - out
     - ``token_t``
     - token stream, one token a cycle at most, never stalled
   * - ``fs_report_valid_o``, ``fs_report_o``
     - out
     - ``burst_report_t``
     - one report per verdict with the verdict, frequency left zero
   * - ``fs_acq_locked_o``
     - out
     - 1
     - in lock (a valid header has been seen since the last hunt)
   * - ``fs_acq_uw_found_o``
     - out
     - 1
     - pulse per valid header, in lock or from hunting
   * - ``fs_acq_header_busy_o``
     - out
     - 1
     - a UW has been accepted and its header is not yet decided, in step
       with ``fs_acq_locked_o`` (the line timer leaves no line meanwhile)
   * - ``fs_acq_confirm_o``
     - out
     - 1
     - pulse per valid header whose UW was the first after hunting or had
       zero rotation in lock (carrier confirmed), with ``fs_acq_uw_found_o``
   * - ``fs_acq_confirm_mod_o``
     - out
     - ``mod_e``
     - modulation of that header, held until the next confirm
   * - ``fs_dil_symbol_o``
     - out
     - 1
     - pulse per symbol received, blocked or not, one cycle after
       ``symbol_valid_i`` (symbol count for the deinterleaver backstop)
   * - ``fs_stat_rotation_o``
     - out
     - 3
     - rotation of the last accepted UW, pi/4 steps
   * - ``fs_stat_events_o``
     - out
     - ``path_events_t``
     - pulses: burst, uw_miss, header_fail, slip, unverified (other bits zero)
   * - ``saturate_o``
     - out
     - 4
     - always zero, see Requantization

UW correlator
-------------

Each symbol's phase is sliced to the nearest 8PSK point k (phase bits
[15:13] plus bit 12), so only the phase is used and the magnitude is ignored.
A blocked symbol contributes nothing. The correlation over the last 64
symbols is

   C = sum over i of u_i exp(j k_i pi/4)

with u_i = +1 or -1 from the UW pattern. A sign flip of a point is its MSB
inverted, so every weighted point is a 3-bit index again. We write
C = (a + b/sqrt 2) + j(c + d/sqrt 2), where each weighted point adds -1, 0
or +1 to each of the four integers. A correlation against a sign pattern is
not a moving sum (every weight moves with the window), so the four sums are
formed by a 64-input adder tree of ternary terms, pipelined in three stages of
four-input sums. 1/sqrt 2 is taken as 181/256, which gives the real and
imaginary parts in Q8.8 symbols within +-16384.

The metric is ``|C|^2`` in Q16 and is compared with the square of the threshold.

- ``FRAME[15:0]`` is the threshold on ``|C|`` in whole symbols. A clean UW gives 64.
  A value above 64 never detects, and the hardware clamps 128 and above.
- For random symbols ``|C|^2`` is close to exponential with mean 64, so one
  position crosses T with probability about exp(-T^2/64). The reset value 40
  gives about 1e-11 per symbol.
- With hard 8PSK slicing the expected ``|C|`` of a UW at Es/N0 of 6 dB is still
  near 58, so 40 leaves a wide margin. Detection in noise is not measured by
  the testbench.

The rotation is the angle of C rounded to a multiple of pi/4. The sector test
compares 256 ``|im|`` with 106 ``|re|`` (tan(pi/8) in Q8) and the reverse, then uses
the signs. A pick is reported nine cycles after the symbol of its last
position enters ``bgl_frame_sync``.

Peak pick
~~~~~~~~~

- Hunting: the first position above the threshold opens a pick, and the
  largest of it and the next two positions is reported.
- Windows: frame sync loads a window (first and last position). The largest
  position above the threshold inside it is reported at the last position, or
  the window is reported as not found. Ties keep the earlier position. A
  window loaded after its last position is reported as not found at the next
  position, once.

The UW sidelobes of the pattern are at most 6 of 64, so the pick lands on the
UW end.

Lock and flywheel
-----------------

Lock control has three states.

HUNT
   The correlator hunts. A reported peak is accepted only when no descriptor is
   waiting to be sent or still ahead of the newest symbol (see Descriptors).
   That normally costs the first 24 symbols after entering HUNT. After a
   restart in mid-payload the hunt descriptor waits for the SEC_UW start of
   the next UW, so nothing is accepted before that start plus 24 symbols. The
   next UW ends 63 symbols after its start and is still found. Carrier
   recovery keeps the payload's M until that SEC_UW start, and the old M over
   the UW, instead of the hunting M.

HEADER
   A UW has been accepted. The correlator is idle while the header is decoded.

WINDOW
   Lock. The correlator searches the candidate UW ends one window at a time,
   each window the candidate +-2 symbols.

After a valid header the next UW end is known exactly. It is the UW end plus
160 plus the payload symbols of this header, so there is one window. When the
burst length is unknown there are three candidates, one for each modulation,
with P from the open frame. They are searched in time order (8PSK, QPSK,
BPSK) and the first window with a peak wins. For P = 3 the 8PSK and QPSK
windows touch, and the shared position belongs to the 8PSK window.

.. list-table:: Lock decisions
   :header-rows: 1

   * - Event
     - Tokens
     - Next
   * - UW found (HUNT)
     - a pending verdict, SLIPPED when the rotation is not zero, else CLEAN,
       then the held MISSING tokens
     - HEADER
   * - UW found (WINDOW)
     - a pending verdict, SLIPPED when the rotation is not zero, else CLEAN,
       then the held MISSING tokens, and a non-zero rotation counts a slip
     - HEADER
   * - every window of a search empty, the UW position blocked and a
       verdict open
     - UNVERIFIED or SLIPPED by the quality rule, then MISSING for the
       expected burst, and a UW miss counted
     - as the row below
   * - every window of a search empty
     - MISSING for the expected burst, held while a verdict is pending, and a
       UW miss counted
     - HUNT after ``miss_limit`` consecutive misses (0 acts as 1), else three
       candidates from the assumed UW end
   * - UW found in a window of the next set (see Flywheel)
     - MISSING for the expected burst and a UW miss counted, then as UW
       found (WINDOW)
     - HEADER
   * - valid header
     - START, then the payload tokens
     - WINDOW, one window
   * - failed header, from HUNT
     - none
     - HUNT
   * - failed header in lock, expected b = 0
     - MISSING
     - HUNT
   * - failed header in lock, expected b > 0
     - MISSING
     - WINDOW, three candidates from this UW end
   * - restart, or the first cycle of an idle hold
     - ABORT if a payload is being read, a verdict if one is pending
       (SLIPPED when deferred, else by the quality rule), then the held
       MISSING tokens
     - HUNT

When all three candidates miss, the flywheel assumes the burst had the last
known modulation and searches three candidates from there again. The miss
counter is cleared by any UW found in lock. A header failure does not count as
a miss.

Flywheel
~~~~~~~~

The next set of candidates does not wait for the BPSK window of the set
before it. With spans S8 < SQ < SB (160 plus the payload symbols of each
modulation) and L the last known modulation, a set from assumed UW end A has
its candidates at A + S8, A + SQ and A + SB, and the next set at A + SL + S8,
A + SL + SQ and A + SL + SB. The next set's 8PSK candidate comes before this
set's BPSK one when L is 8PSK and P > 60, and its QPSK candidate when L is
8PSK and P > 120. With L QPSK the next 8PSK candidate comes first when P > 120.
At P = 2040 and L 8PSK the next set's 8PSK window lies 5,280 symbols before
this set's BPSK window. A set two ahead starts at least 320 symbols after this
set's BPSK window, so at most two sets are open.

Lock control therefore merges two lists in time order and loads the earlier
head each time a window is reported:

- the 8PSK and QPSK candidates of this set and then of the next set, which are
  always in order (the next 8PSK candidate is at least 160 symbols after this
  QPSK one);
- the BPSK candidate of the oldest open set.

A window is in place three cycles after the correlator takes the last
position of the window before, one cycle for the report, one for the decision
and one to set up the bounds. Symbols are at least three cycles apart, so no
position is lost between two windows. ``bgl_frame_sync_sva`` asserts that no
window is loaded after the correlator has taken its first position.

- A peak in this set's windows is accepted as usual.
- A peak in a window of the next set means that this set's burst was missed.
  Its MISSING token and UW miss are given, the UW is accepted, and the
  remaining windows of this set are dropped.
- An empty BPSK window ends the set as a miss, and the next set becomes the
  oldest.
- The next set's candidates are searched only when a miss of this set would
  not reach ``miss_limit``. The limit is taken when a set starts (at the valid
  header, the failed header or the miss that opens it).

Two candidates within four symbols share window positions. A shared position
belongs to the earlier candidate of one set (the 8PSK window for P = 3) and to
the older set across two sets. A candidate of the next set that coincides with
this set's BPSK one (P = 60 or 120) is searched in that window.

Idle hold
~~~~~~~~~

A path whose ``CTRL.enable`` is cleared must accept nothing, yet its held
loops still pass symbols. ``bgl_demod_path`` therefore raises
``acq_fs_hold_i`` one cycle after the acquisition controller enters
``ACQ_IDLE``, from a flop that is set in reset, and frame sync holds every
submodule in its restart for as long as the level stays high.

- The first cycle of the hold is a restart (the restart row above). A payload
  being read gets ABORT and no verdict or report, a pending verdict is given
  by the restart rules, the held MISSING tokens follow, and a header being
  decoded is dropped with nothing sent.
- Only that first cycle requests a SEC_HUNT descriptor, so carrier recovery
  gets one descriptor per hold and not one every 24 symbols.
- While the hold lasts the correlator is cleared every cycle, so no UW is
  hunted and no header is started. No burst, UW miss, header failure or slip
  is counted, and ``fs_acq_locked_o`` reads 0 from the third cycle.
- Symbols are still counted on ``fs_dil_symbol_o``, as blocked symbols are,
  so the deinterleaver's backstop keeps running.

The controller leaves ``ACQ_IDLE`` by a cold entry, which sends its restart
pulse in the cycle the state changes. The hold falls one cycle later, so the
two overlap, and frame sync then hunts exactly as after a restart, with the
correlator history filled from the release.

The path also raises ``acq_fs_hold_i`` from reset and from every carrier
reseed until the carrier seed has set the loop phase (``crec_fs_hold_o``, see
Seed in the carrier recovery notes), because a rotation measured before the
seed's phase jump no longer holds after it. That hold rises in the cycle of
the restart pulse that comes with the reseed, so its first cycle requests no
second SEC_HUNT descriptor, and a UW that ends before the jump is not taken.

Verdicts
~~~~~~~~

A verdict is pending from the end of a burst's payload to the verdict point,
where the one window searched after its valid header is decided. That is the
expected position of the next UW, and it is reached whether the path is
blocked there or not, because blocked symbols still arrive and are counted.
The search there gives the verdict:

- A UW found with zero rotation gives CLEAN (verified), and one found with a
  rotation gives SLIPPED and counts a slip.
- A miss with the UW position blocked gives UNVERIFIED when the quality rule
  below holds and SLIPPED otherwise, and the MISSING token of the lost burst
  follows in the same cycle, behind the verdict.
- A miss with no blocked symbol defers the verdict to the next UW found, in
  lock or after a return to hunting, and a rotation there marks the burst
  slipped.

The UW position is blocked when any symbol with ``blocked`` set arrives from
the first symbol of the earliest candidate UW (window start minus 63) until the
search is decided. The decision comes nine cycles after the window's last
symbol, so up to three later symbols may also count. A UW is looked for in
blocked symbols too, and a partly blocked UW that is still found gives CLEAN
or SLIPPED as usual.

The quality rule looks at the last 64 payload symbols of the burst that were
not blocked, or at all of them when fewer than 64 were. It holds when every
one of them had ``quality_valid`` set and ``quality`` (unsigned, log2 of the
short-window Es/N0 in Q4.4) at or above the ``VERDICT`` field of the symbol's
own ``modulation`` (``verdict_bpsk``, ``verdict_qpsk`` or ``verdict_8psk`` in
``frame_cfg_t``, the 8PSK field also for the reserved code), and at least one
unblocked payload symbol was seen. The payload unit keeps a count of good
unblocked symbols since the last bad one, saturating at 64, and a flag for a
bad one in this payload, so no window of past values is stored. The compare
with the register is made as each symbol enters frame sync, so a register
write applies from the next symbol. The rule is there because the lock
detector works on M times the phase error and cannot see a slip of 2 pi/M,
whereas a slip in a fade comes with a drop of the short-window Es/N0.

The walk rule looks at the carrier loop itself. A loop that slips moves its
NCO by 2 pi/M away from the line that its integrator draws, and a clean loop
stays on that line. The payload unit takes the NCO phase (16 bits, a port of
``bgl_carrier_rec`` that shows its rounded NCO register) and the integrator
when the first payload symbol reaches the payload tap, adds the integrator
taken then to a line at every loop update that carrier recovery presents,
and keeps the difference between the NCO's change and that line in a
register. Both are modulo 2 pi in 30 bits, so no requantization is needed.
At the end token the magnitude is compared with ``VERDICT[31:24]`` times
2 pi/(256 M). The NCO register and the integrator are written in the cycle
in which carrier recovery presents the symbol that used them, so the phase
and the count of updates always refer to the same updates. The updates
counted are those of the symbols about 17 after the payload's own, which is
the latency from carrier recovery to the payload tap. A field of 0 turns the
rule off. The verdict at a blocked UW position, and at a restart before the
verdict point, is unverified only when both rules hold.

The MISSING tokens of UWs missed while a verdict is deferred are held (up to
``miss_limit``, at most 15) and sent one per cycle right after the verdict,
so the deinterleaver sees every verdict of a frame before any token of a
later burst, and the frame is not closed early by the next frame's MISSING
token.

A restart re-seeds the carrier, and after it the symbol count can no longer
place the UW, so no verdict is left pending across a restart:

- A restart after the verdict point finds the verdict already given and
  changes nothing.
- A restart before the verdict point gives the verdict at once by the quality
  rule, UNVERIFIED or SLIPPED, as a blocked UW position would.
- A restart while the verdict is deferred gives SLIPPED, because the missed
  UW was not blocked and the burst has no other check.

Without a restart, frame sync may hunt for a long time with a deferred
verdict. The deinterleaver's backstop then closes the frame, and the late
verdict is ignored.

The expected burst (frame counter and b) advances by one for every valid or
missing burst, with the open frame's D. It names the MISSING tokens, whose n,
p, m and D come from the open frame and whose modulation is that of the last
valid burst. The open frame is kept through hunting and restarts and is
cleared only by reset. The deinterleaver decides frame identity, so a MISSING
token named wrongly after a long flywheel run costs nothing worse than a
burst it already treats as absent.

Verdict threshold
-----------------

Each modulation has its own Es/N0 field of ``VERDICT``, because one value
cannot serve all three. An 8PSK burst 3 dB below its lowest Es/N0 (11 dB)
reads a higher short-window Es/N0 than a QPSK burst at its lowest (8.5 dB).
The walk field is one value in units of 2 pi/M for every modulation. We
measure both with ``make verdict-threshold``, which runs the path bench
(``bgl_demod_path``, ``dv/tests/path/test_path_verdict.py``) once per
modulation and Es/N0. The points are the lowest Es/N0 that the reacquisition
runs use for each modulation (BPSK 6 dB, QPSK 8.5 dB, 8PSK 14 dB) and 3 dB
below it.

- Each run has 400 measured bursts of D = 1 with 256 payload symbols, after
  4,000 symbols for lock, at roll-off 0.20, 50 ppm clock offset and a carrier
  offset of 0.05 Rs.
- After each measured burst, signal and noise are both removed for 120
  symbols from 24 symbols into the next UW. The gap is far shorter than
  ``GAP``, so the path resumes without a restart, and the next burst is
  missing. The gap leaves no noise, so the reset ``BLOCK_THRESHOLD`` tags it
  at every Es/N0 here.
- In every other measured burst the carrier phase steps by 1.25 pi/M, in
  either direction, 128 to 239 symbols before the payload's end. The loop
  pulls the wrong way and settles 2 pi/M away from the signal, so the burst
  is slipped in truth. Such a burst is followed by one more plain burst,
  because the loop integrator takes over a thousand symbols to return after
  a slip (see the last point under the table).
- A burst is slipped in truth when the corrected phase of its last 32
  unblocked payload symbols, against the symbols sent, is nearer a non-zero
  multiple of 2 pi/M than zero. This also counts slips that noise makes.

The bench keeps a copy of the delay line from the frame sync input to the
payload tap and records, for each measured burst, the lowest ``quality``
over the last 64 unblocked payload symbols (an invalid estimate counts as -1)
and the walk as the specification states it, from the NCO and integrator
registers of carrier recovery. One run therefore gives the share for every
field value. It checks its copy against the compare in frame sync on every
symbol, its walk against the payload unit's walk result at every payload end,
and the verdict of every measured burst against both rules at the register
values, and it fails with fewer than 180 clean or 180 stepped verdicts. For a
measured burst without a blocked-UW verdict it logs frame sync's tokens and
events around it. ``verdict_table.py`` writes the tables to
``build/verdict_threshold/results.md``. For exploration,
``BGL_VERDICT_PAIRS`` cuts the burst count, and ``BGL_VERDICT_EXACT=1``
steps the carrier by exactly 2 pi/M in the last 4 to 59 symbols instead.

We chose each Es/N0 field as the value that maximizes the share of clean
bursts passed at the lowest Es/N0 minus the share passed 3 dB below, taking
the lower value on a tie. A run with ``BGL_VERDICT_SEED=2`` and the register
at 0x20 for every modulation gave 0x14 (3.8 dB) for BPSK, 0x24 (6.8 dB) for
QPSK and 0x41 (12.2 dB) for 8PSK (recorded in commit ``bf91811``). That run,
and the first runs of the walk rule, used the exact steps of
``BGL_VERDICT_EXACT=1``, which no receiver can tell
from a clean burst and which the loop does not follow. A slipped burst then
passed about as often as a clean one, and a walk check on that step saw
nothing. The walk field is 0x40 (a quarter of 2 pi/M), between the largest
walk of a clean burst at the lowest Es/N0 in exploratory runs of 20 to 60
bursts (0.09 of 2 pi/M) and the smallest walk of a stepped burst there
(0.33), recorded in commit ``c618b0c``. In the run below the largest clean
walk at the lowest Es/N0 was 0.148 (QPSK 8.5 dB) and the smallest stepped
walk 0.221 (the same point).

.. list-table:: Blocked-UW bursts passed unverified at the reset values, ``make verdict-threshold`` (seed 1, ``f680073``)
   :header-rows: 1

   * - Point
     - Class
     - Bursts
     - Quality rule holds
     - Walk rule holds
     - Unverified (95 % interval)
   * - BPSK 6 dB
     - clean
     - 200
     - 200
     - 200
     - 200, 1.000 (0.981 to 1.000)
   * - BPSK 6 dB
     - slipped
     - 200
     - 9
     - 0
     - 0, 0.000 (0.000 to 0.019)
   * - BPSK 3 dB
     - clean
     - 199
     - 3
     - 196
     - 3, 0.015 (0.005 to 0.043)
   * - BPSK 3 dB
     - slipped
     - 198
     - 0
     - 0
     - 0, 0.000 (0.000 to 0.019)
   * - QPSK 8.5 dB
     - clean
     - 200
     - 199
     - 200
     - 199, 0.995 (0.972 to 0.999)
   * - QPSK 8.5 dB
     - slipped
     - 200
     - 35
     - 1
     - 0, 0.000 (0.000 to 0.019)
   * - QPSK 5.5 dB
     - clean
     - 199
     - 0
     - 198
     - 0, 0.000 (0.000 to 0.019)
   * - QPSK 5.5 dB
     - slipped
     - 197
     - 0
     - 36
     - 0, 0.000 (0.000 to 0.019)
   * - 8PSK 14 dB
     - clean
     - 200
     - 200
     - 200
     - 200, 1.000 (0.981 to 1.000)
   * - 8PSK 14 dB
     - slipped
     - 200
     - 39
     - 0
     - 0, 0.000 (0.000 to 0.019)
   * - 8PSK 11 dB
     - clean
     - 200
     - 1
     - 200
     - 1, 0.005 (0.001 to 0.028)
   * - 8PSK 11 dB
     - slipped
     - 194
     - 0
     - 55
     - 0, 0.000 (0.000 to 0.019)

Here slipped means slipped in truth. The stepped bursts that were not
slipped in truth (3 at QPSK 5.5 dB and 6 at 8PSK 11 dB, where the loop
pulled the right way) and one slip that noise made in an unstepped burst at
QPSK 5.5 dB are left out of the table. All ten were slipped by the quality
rule. No other point had a noise slip, so the walk rule's share on slips
that noise makes is not measured.

- The walk rule costs no clean burst at the lowest Es/N0, where its largest
  walk was 0.148 of 2 pi/M against the limit of 0.25. The quality rule slips
  one clean QPSK burst there.
- At the lowest Es/N0 the quality rule alone passes 4.5 % (BPSK), 17.5 %
  (QPSK) and 19.5 % (8PSK) of the loop slips, whose short-window Es/N0 was
  back above the field over the last 64 symbols. The walk rule refuses all of
  them but one QPSK burst, which the quality rule refuses, so none passes
  both.
- 3 dB below the lowest Es/N0 the loop pulls slowly, and 36 QPSK and 55
  8PSK slips walk less than the limit. The quality rule refuses them, as it
  refuses nearly every burst at those points.
- A clean burst that follows a loop slip by less than about a thousand
  symbols still carries the integrator's tail. In an exploratory run of 100
  bursts without the settling burst such bursts walked up to 0.42 of 2 pi/M
  at BPSK 6 dB and would be slipped if their next UW were blocked (recorded
  in commit ``c618b0c``).

Bursts without a blocked-UW verdict
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At BPSK 3 dB, ``make verdict-threshold`` on ``689dc76`` (same seed, exact
steps) gives a blocked-UW verdict to all but 2 clean and 2 stepped bursts.
Those four are bursts whose own header failed at 3 dB, two of them after
their UW was found with a rotation, so they were missing. The point passes
its count check. Carrier recovery holds its lock detector over a payload of
unknown modulation because, on ``c6fd274`` without the hold, the detector fell
in the missing burst after a blocked UW, the controller restarted the path
or dropped the loop to its acquisition gear, the next header failed, and only
105 of 200 clean and 85 of 200 slipped bursts got a verdict.

Header
------

Frame sync keeps a delay line of the last 16 symbols. The header is read at
tap 10 and the payload at tap 16. A UW accepted up to ten symbols after its
last symbol therefore still sees its header from the first symbol, and the
header result is known before the first payload symbol reaches the payload
tap. Both margins are asserted by the checker.

Every start (header, payload, window end) is found with the half-range
compare, never by equality. A start that has already passed at its tap fires
at the next symbol, once. The header then ends 96 symbols later, so a header
read late fails its checks instead of holding the lock control, and the
payload takes the next symbol as its first. The margins above keep this from
happening in operation.

The header is decided from the phase, not from the demapper's bits, because
carrier recovery still runs the previous section's M over its first symbols.
Carrier recovery applies the new rotation from header symbol 32 on, so frame
sync subtracts the rotation from header symbols 1 to 31 itself. A bit is 1
when the rotated phase lies in (pi/2, 3 pi/2).

Every 24 symbols one word goes to ``bgl_golay_dec``. The decoder is a
five-stage pipeline with the syndrome s = info A + check, where A is the check
part of the systematic generator. The code is self-dual, so A is orthogonal
and the second syndrome is s A^T. The error patterns are searched in the usual
four groups (weight of s at most 3, weight of s + row j at most 2, and the same
for s A^T and the columns). No pattern of weight 3 or less means four or more
errors, so four errors are always detected.

The header is valid when all of these hold:

- Every word decodes, the CRC-8 matches and no header symbol is blocked.
- Modulation is not 3, 2 <= p <= 32, p < n, D <= n, m n <= 2040 and b < D.
- When the frame counter equals the open frame's, n, p, m and D equal the
  open frame's. A new frame counter opens a new frame, whatever its b.

Note that m n <= 2040 cannot fail with 3-bit m and 8-bit n, and the check is
kept for the record. A valid header updates the open frame with its P and the
burst length in symbols for each modulation (160 plus 8P, 4P and
ceil(8P/3), the last from a Q16 reciprocal of 3 that is exact for these
sizes). The result is known ten cycles after the last header symbol reaches
the header tap.

Descriptors
-----------

Carrier recovery applies a descriptor when its own symbol reaches the start
sequence. Frame sync sends them in start order, and a descriptor is only sent
once frame sync's newest symbol has reached the previous descriptor's start.
Carrier recovery therefore never holds more than one pending descriptor
(besides the one it is applying). The previous start is forgotten once it is
reached. A start kept longer would look ahead again after 32,768 symbols of
hunting and hold every request and every UW back for the next 32,768.

.. list-table:: Descriptors per burst
   :header-rows: 1

   * - Sent when
     - Start
     - Section, M
     - Rotation, confirm
   * - UW accepted
     - UW end + 32
     - SEC_HEADER, BPSK
     - rotation at the UW, 0
   * - first Golay word decoded
     - UW end + 97 (first payload symbol)
     - SEC_PAYLOAD, the word's modulation, or MOD_RSVD when the word fails
       or gives 3
     - 0, 1 when the word decoded with a defined modulation
   * - valid header
     - next UW start, or 24 symbols ahead if later
     - SEC_UW, the payload's modulation
     - 0, 0
   * - failed header in lock (b > 0), or a missed window after a valid header
     - 24 symbols ahead
     - SEC_PAYLOAD, MOD_RSVD
     - 0, 0
   * - entering HUNT (failed header, miss limit, restart)
     - 24 symbols ahead
     - SEC_HUNT
     - 0, 0

The rotation is applied at the first UW as the ambiguity fix and at every
later UW as the slip fix, always cumulative in carrier recovery. Carrier
recovery keeps its old M on SEC_UW whatever the descriptor's M field says, so
a burst of unknown modulation is run as SEC_PAYLOAD with MOD_RSVD up to the
next accepted UW. Carrier recovery runs its loop with M = 8 there and holds
its lock detector until the next header descriptor. MOD_RSVD is sent rather
than 8PSK because an M = 8 lock term on a BPSK or QPSK burst reads almost
nothing at their working Es/N0, and the detector would drop lock in the lost
burst and restart the path.

Confirm
~~~~~~~

The payload descriptor clears the unconfirmed state when the first Golay word
decodes with a defined modulation. By then the UW has been accepted and its
rotation has been applied from header symbol 32 on, so the first good burst
after a reacquisition is not erased.

We cannot wait for the CRC. The demapper erases while the path is
unconfirmed, so the confirm must reach carrier recovery before the first
payload symbol (UW end + 97) does. The CRC needs the last header symbol
(UW end + 96), and carrier recovery handles the payload symbol after it up to
23 symbols before frame sync sees it. In this design the header result is
known when the newest symbol is UW end + 110 at three cycles per symbol (header
tap 10, decoding 10 cycles). A confirm sent then would start at UW end + 134
and the first 37 payload symbols of the burst would be erased.

The early confirm costs nothing at the token output. Bytes leave only after a
valid header, and a valid header has its first word decoded, so every byte
comes from a burst that confirmed at its own payload start. A hunted UW whose
header then fails leaves the path confirmed while it hunts, but no byte leaves
before the next valid header.

A payload descriptor with confirm set may still be pending in carrier
recovery when a restart re-seeds it, and would then clear the unconfirmed
state early. Frame sync emits no bytes between a restart and the next accepted
UW and header, and that UW sends its own rotation and confirm, so no byte is
affected.

Carrier confirm to acquisition
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``fs_acq_confirm_o`` tells the acquisition controller that the carrier it
holds is the wanted one, so the offset store may learn it. It pulses with
``fs_acq_uw_found_o`` when the header is valid and its UW was accepted from
hunting or in a window with zero rotation. A UW found with a rotation in lock
is a slip and does not confirm. Unlike the early confirm of the payload
descriptor, it waits for the CRC, because a wrong line must never teach the
store.

Lead and margin
~~~~~~~~~~~~~~~

The lead is the start sequence minus frame sync's newest symbol when the
descriptor is chosen. At three cycles per symbol, the worst case:

.. list-table::
   :header-rows: 1

   * - Descriptor
     - Lead (symbols)
   * - header, UW found at the early edge of its window
     - 24
   * - payload
     - 60 or more
   * - SEC_UW, SEC_PAYLOAD with MOD_RSVD, SEC_HUNT
     - 24 or more

A descriptor reaches carrier recovery in time when carrier recovery runs fewer
than 24 symbols ahead of frame sync (23 symbols, 69 cycles at the top rate,
covers carrier recovery, the demapper and the descriptor register). Carrier
recovery's own pipeline is expected to take a third of that. The checker
``bgl_frame_sync_sva`` asserts a lead of at least 24 on every descriptor and
that each is sent only once the previous start has been reached, which puts
the starts in order. ``bgl_frame_desc_sva`` asserts that a start holding
requests back lies at most one longest burst (16,480 symbols) ahead, and that
only a hunt request replaces one still waiting. The testbench's carrier
recovery stub runs a configurable number of symbols ahead and flags any
descriptor that arrives after its start symbol. It passes at 20 symbols
(``long_latency``), and a run at 26 symbols flagged the header descriptors
(recorded in commit ``51c3e3a``).

Payload and tokens
------------------

The payload unit starts at UW end + 97 with the scrambler at all ones, takes
1, 2 or 3 bits per symbol by the header's modulation, descrambles them and
packs bytes MSB first. A byte is erased when any symbol under it is erased,
and its reliability is the lowest of those symbols. Pad bits of the last
8PSK symbol are dropped.

The token stream per burst is START, P bytes, END and then a verdict, or
START, some bytes and ABORT, or MISSING alone. The verdict of a burst
(CLEAN, UNVERIFIED or SLIPPED) is sent at the verdict point, after a deferral
at the next UW found, or at a restart (see Verdicts). A SLIPPED token that no
UW showed (by the quality rule, or a deferred verdict at a restart) has its
``erased`` field set, which the diversity selector reads. CLEAN and
UNVERIFIED carry it clear, and the other control tokens leave it undefined.
A burst that ends in the restart cycle still gets END and its verdict by the
quality rule. A restart while a header is being decoded sends nothing for
that burst. ``bgl_token_sva`` checks the grammar, the byte count and that
END, ABORT and the verdict repeat START's descriptor.

A report (descriptor, verdict, Es/N0, frequency zero) goes out with every
verdict. The verdict field is 0 for CLEAN, 1 for UNVERIFIED and 2 for
SLIPPED. The Es/N0 is the last value from the demapper, which reports a payload section
when it ends. For a burst with a verdict that is its own payload, because the
section ends at the next UW start and the verdict follows at least 64 symbols
later. While a verdict is held past a missed UW, new Es/N0 values are not
taken, because the MOD_RSVD payload section run for the lost burst reports one
of its own.

The queue in front of the token output holds four tokens and emits one a
cycle. Payload tokens come at most two per symbol (the last byte and END), and
control tokens at most two per UW decision. Held MISSING tokens follow a
verdict one per cycle, while no payload runs, so the queue never fills. At a
blocked UW position the verdict and the MISSING token are pushed in one cycle, verdict
first by port order.

.. list-table:: Latency at three cycles per symbol
   :header-rows: 1

   * - From
     - To
     - Latency
   * - last symbol of a byte at ``symbol_i``
     - BYTE token
     - 16 symbols + 4 cycles
   * - last position of a pick at ``symbol_i``
     - pick reported
     - 9 cycles
   * - UW end at ``symbol_i``, in lock
     - verdict of the previous burst, header descriptor
     - 2 symbols (window end) + 11 cycles
   * - last header symbol at ``symbol_i``
     - header result
     - 10 symbols + 10 cycles, START 3 cycles later
   * - header symbol 24 at ``symbol_i``
     - payload descriptor
     - 10 symbols + 9 cycles

Requantization
--------------

Frame sync drops no LSBs of a measured value. The phase slice to the nearest
8PSK point is a decision on a modular quantity, where saturation would be
wrong, and all correlator and header arithmetic is exact. ``saturate_o`` is
therefore tied to zero.

Verification
------------

The benches are in ``dv/tests/framing`` (pytest ``test_framing.py``, part of
``make test``). They use their own transaction model of the framing
(``framing_model.py``, with the UW, Golay, CRC-8, scrambler, Gray maps,
bursts, and a burst-level model of the lock rules above). A carrier recovery stub applies
the design's descriptors (rotation, M, section, confirm), erases symbols while
unconfirmed, demaps with the applied M and reports Es/N0 as the start of the
payload section that ended, so the reports can be matched. Tokens, descriptor
fields and starts, reports, events, the UW-found count and the carrier
confirms with their modulation are compared with the model, and the symbol
pulses are counted against the symbols driven. The hold tests drive the hold
as the controller does, with its restart pulse at the release. The bench
checks that frame lock reads 0 within three cycles of the hold and that no UW,
burst or report is seen while it lasts, and ``bgl_frame_sync_sva`` asserts
the same cycle by cycle with the only descriptor sent being SEC_HUNT.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - Case
   * - lock_clean
     - hunting with a pi/2 rotation, mixed modulations, erased and blocked
       payload symbols, sequence numbers wrapping, symbols 3 to 5 cycles apart
   * - odd_ambiguity
     - 3 pi/4 rotation with three errors in every header word (so a header
       symbol rotated twice or not at all around symbol 32 fails the
       header), a pi slip, short payloads (P = 3 and 6), 8PSK hunting
   * - slip
     - +pi/4 and -pi/4 slips in 8PSK payloads, SLIPPED verdicts
   * - header_errors
     - three errors per Golay word corrected, four detected, a blocked header
       symbol
   * - modulation_change_header_fail
     - 8PSK to BPSK with the first word lost, a later word lost, and a lost
       header at b = 0 that returns to hunting
   * - invalid_fields
     - modulation 3, p of 1, 30 (= n) and 33, D > n, b >= D, a changed n in
       the open frame, a bad CRC
   * - code_change_lost_first
     - the last burst of a frame and b = 0 of the next frame with a new n
       lost, and the next frame's later bursts accepted
   * - missing_bursts
     - one lost UW bridged, three lost in a row return to hunting
   * - flywheel_behind, flywheel_longest
     - two lost UWs whose next UW lies in a window of the second flywheel set
       before the BPSK window of the first (QPSK then 8PSK at P = 200, 8PSK
       then QPSK at P = 2040)
   * - flywheel_shortest
     - two lost UWs at P = 3 after a QPSK, an 8PSK and a BPSK header (QPSK then
       8PSK, 8PSK then BPSK, BPSK then 8PSK), across frame boundaries
   * - flywheel_coincide
     - the next set's candidate at, 2 before and 4 before the first set's BPSK
       candidate (P = 120 after QPSK, and 60, 61 and 62 after 8PSK)
   * - flywheel_limit
     - a miss limit of 4 at P = 200 in 8PSK: three lost UWs bridged by the
       third set, four return to hunting with the fourth set's UW unsearched
   * - symbol_count_shift
     - UWs one symbol late, two early and two late, inside the window
   * - restart_mid_burst, restart_at_last_byte, restart_at_end
     - ABORT, and both outcomes at the end token (UNVERIFIED by the quality
       rule when END is sent)
   * - slip_before_missed_uw
     - a pi/4 slip in an 8PSK burst whose next UW is missed unblocked (random
       symbols in its place) gives SLIPPED from the UW after, then the held
       MISSING token
   * - slip_before_missed_uw_hunt
     - the same with a miss limit of 1, so the verdict comes from the UW
       found by hunting, with no slip counted
   * - missed_uw_then_restart
     - a restart after a UW missed unblocked gives the burst before it
       SLIPPED, then the held MISSING token
   * - blocked_uw_after_burst
     - a blockage from the symbol after a burst's last one over the next UW
       gives UNVERIFIED with the burst's bytes unerased, and MISSING right
       after
   * - blocked_uw_inside_burst
     - a blockage from 100 symbols before a burst's end over the next UW, with
       the quality taken before the blockage and the blocked bytes erased
   * - blocked_uw_quality
     - a low quality outside the last 64 symbols (UNVERIFIED), inside them
       (SLIPPED), an invalid estimate (SLIPPED) and a 16-symbol payload
       (UNVERIFIED)
   * - blocked_uw_threshold
     - quality equal to the ``VERDICT`` field of the burst's modulation holds,
       one LSB below does not, with a different value in each field
   * - slip_before_blocked_uw
     - an 8PSK slip in the last symbols before a blocked UW with the quality
       dipping around it gives SLIPPED
   * - blocked_uw_depth_one
     - with D = 1 and the UW after a frame's only burst blocked, UNVERIFIED
       and then the next frame's MISSING token
   * - restart_after_blocked_verdict, restart_before_verdict,
       restart_before_verdict_low_quality
     - a restart after the verdict point changes nothing, one before it gives
       UNVERIFIED or SLIPPED by the quality rule
   * - hold_mid_payload, hold_in_header, hold_in_header_late
     - an idle hold raised in mid-payload (ABORT), before the first header
       word is decoded (no payload descriptor) and after it, over one or two
       UWs that are not accepted, then hunting from the release
   * - hold_before_verdict, hold_after_missed_uw, hold_to_end
     - a hold before the verdict point (UNVERIFIED), one after a UW missed
       unblocked (SLIPPED and the held MISSING token), and one kept to the
       end of the stream
   * - long_latency
     - carrier recovery 20 symbols ahead, symbols 3 to 6 cycles apart
   * - long_hunt
     - a UW found 33,000 symbols after the hunt descriptor's start is accepted
   * - crc_fail_after_hunt
     - a hunted UW whose first word decodes and whose CRC fails sends a
       confirm but no token, and the next burst is accepted unerased
   * - golay_words
     - 400 codewords with 0 to 4 errors and 400 random words against a
       nearest-codeword search
   * - uw_hunt, uw_windows
     - correlator picks, rotation and metric against the correlation formula
       above, partial blockage and threshold
   * - uw_late_window
     - a window loaded after its last position reports not found once, at
       the next position, and a later window still finds its UW
   * - header_late_start, payload_late_start
     - a start already passed collects the header, or the payload, from the
       next symbol, once
   * - payload_walk
     - the walk rule for each modulation with walks 2 % under and over the
       limit of field 0x40, either sign, field 0xC8, and field 0 with a walk
       of 1.5 times 2 pi/M, against a loop model 17 symbols ahead whose rate
       wraps the phase

Detection and false-alarm rates in noise are not covered here. The interplay
with the real carrier recovery and demapper is left to the top-level tests.

Limits
------

- A burst with a 2 pi/M slip before a blocked unique word passes unverified
  about as often as a clean one at the same Es/N0 (Verdict threshold). The
  slip then reaches RS as byte errors, and beyond p/2 of them a wrong
  codeword can leave the decoder unflagged.
- A restart before the verdict point takes the quality rule whatever its
  cause, a partly blocked unique word that is missed counts as blocked, and
  ``PATH_SLIPS`` does not count slips given by the quality rule.
- In the run with the held lock detector, 3 clean and 5 slipped planned
  bursts at BPSK 3 dB still got no blocked-UW verdict (recorded in commit
  ``772f316``). They were not traced.
