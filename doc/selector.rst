Diversity selector
==================

In the diversity build the two paths' token streams meet in
``bgl_div_select``, which aligns them by burst and hands one token stream of
the same form to the deinterleaver. Each path's stream enters a skew FIFO. The
selector matches the bursts at the FIFO heads by frame counter and burst index,
takes every payload byte from the better copy, and sends the burst on with a
selection report. Nothing pushes back into a path. A path's tokens are always
taken, and a FIFO that fills costs that path's copy, never a stall.

The unit is ``bgl_div_select`` with three submodules.

============================  ========  =============================================
Submodule                     Count     Contents
============================  ========  =============================================
``bgl_div_select_input``      per path  input register, grammar tracking and the two
                                        FIFOs of the skew buffer
``bgl_div_select_reader``     per path  state of that path's copy of the burst being
                                        selected, and the flush of dropped copies
``bgl_div_select_verdict``    one       vote of the copies' verdicts and the timer
                                        that gives up a missing one
============================  ========  =============================================

The burst decisions, the byte choice, the output stream and the report sit in
``bgl_div_select`` itself. Only the diversity build instantiates it, so the
single-path build holds no selector logic.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 14 54

   * - Port
     - Dir
     - Type
     - Description
   * - ``cfg_i``
     - in
     - ``div_cfg_t``
     - Timeout in bytes (register ``DIVERSITY[8:0]``).
   * - ``path_sel_tok_valid_i``, ``path_sel_tok_i``
     - in
     - 2 x ``token_t``
     - Token stream of each path, at most one token a cycle per path, no
       ready.
   * - ``path_sel_symbol_i``
     - in
     - 2
     - Symbol pulse of each path.
   * - ``sel_dil_tok_valid_o``, ``sel_dil_tok_o``
     - out
     - ``token_t``
     - Selected token stream, registered, at most one token a cycle.
   * - ``sel_dil_symbol_o``
     - out
     - 1
     - Symbol pulse for the backstop, one cycle later: path 0's, or path 1's
       while path 0 is silent (see Symbol pulses).
   * - ``sel_report_valid_o``, ``sel_report_o``
     - out
     - ``sel_report_t``
     - One selection report per burst, in the cycle of its last token.
   * - ``sel_stat_events_o``
     - out
     - ``sel_events_t``
     - One-cycle event pulses for the counters.

Skew buffer
-----------

A path's stream is split into two ``bgl_fifo`` instances in flops. Bytes and
control tokens go to separate FIFOs because a byte needs 17 bits and a control
token 51, and a 256-byte buffer of whole tokens would be far over the
4,096-bit limit that synthesis puts on one memory.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Entry
     - Depth
     - Bits
   * - byte
     - data (8), erased (1), reliability (8)
     - 192
     - 3,264
   * - control
     - kind (3), descriptor (39), byte count (8), unshown slip (1)
     - 16
     - 816

One path's buffer is 4,080 bits, so it stays within the limit even counted as
one FIFO. The byte FIFO holds 192 bytes and not 256, because 256 bytes of 17
bits alone come to 4,352 bits.

The byte count is written with END and ABORT and holds the number of bytes of
the burst that entered the byte FIFO, modulo 256. The reader of a copy needs
only the bytes still to come, which are all in the FIFO once END or ABORT is
at the head, so eight bits are enough. The bytes after a start all belong to
that burst until its END or ABORT has entered the control FIFO, because a path
sends END before the next START.

A token is registered at the input and pushed in the next cycle. The input
stage keeps the burst grammar of its path and protects the FIFOs:

- A START is taken only when the control FIFO has room for three entries
  (START, END and verdict). Otherwise the whole burst is dropped at the input.
- A MISSING is taken when the control FIFO is not full, and dropped
  otherwise.
- A byte that finds the byte FIFO full cuts its burst. It and the later bytes
  of the burst are dropped, END is written as ABORT and the verdict is
  dropped.
- Bytes, END and ABORT outside a burst and a verdict not following END are
  dropped, and a START or MISSING inside a burst is dropped and closes that
  burst with ABORT. A path never sends these, and the checker flags them.

Each drop or cut pulses ``overflow`` once. It is a safety net. In normal
operation the force rule below keeps the buffers from filling.

Burst decisions
---------------

A burst is keyed by {frame counter, burst index}. The selector holds the key of
the last burst it sent. A head START or MISSING is late when it names that
burst or an earlier one, that is when its frame counter is 1 to 15 behind the
last one (modulo 4,096), or equal with a burst index not above the last. This
is the deinterleaver's rule for a closed frame, so nothing the deinterleaver
would have kept is dropped here.

When the selector is free (the previous burst has left), it decides one head
per cycle in this order:

1. A late head is dropped (path 0 first). A late START has its bytes, its END
   or ABORT and its verdict flushed, and every flushed byte pulses
   ``late_byte``.
2. Both paths show a head with the same key. Two STARTs with equal descriptors
   make a matched burst. A START and a MISSING make a burst of the START's path
   alone. Two MISSINGs leave as one MISSING with path 0's descriptor.
3. Both paths show heads with different keys. The earlier key, by a
   half-range compare of the 16-bit key, leaves alone and the other path is
   absent for it.
4. Only one path shows a head. It leaves alone, with the other path absent,
   once its path has delivered at least ``timeout`` bytes after it (all bytes
   in its byte FIFO count, of this burst or later ones), once its path has
   sent a MISSING after it, or at once when its path's buffer is at the force
   level. The timeout is ``cfg_i.timeout_bytes`` clamped at 160 (see Force
   rule). A timeout of 0 never waits. A head released by the force level
   alone is a forced step. One that the timeout bytes or a later MISSING also
   release is not.

A path that is flushing a dropped copy shows no head until the flush is done.
A path absent for a burst pulses ``absent`` once. If that path later delivers
its copy, the copy is late and is dropped as above.

The MISSING rule is there for a path that stops sending bytes. A path that
is blocked sends MISSING for the bursts it loses and then hunts in silence.
Without the rule, its last received bursts would wait for bytes that come only
after the blockage, and the deinterleaver's backstop could close their frame
first.

The decision is made in the cycle in which the count reaches the timeout, or
later if the selector is still busy with an earlier burst. A START that reaches
the input no later than the other path's timeout-th byte after its start, and
no later than the other path's next MISSING, is therefore always matched. A
head that has met none of these conditions waits, however long, so the last
burst before both paths fall silent leaves only when either path sends again.

Byte choice
~~~~~~~~~~~

Within a matched burst the selector waits for byte i from every copy that can
still deliver it and then takes the copy with the larger {not erased,
reliability}, path 0 on a tie. So an unerased copy wins over an erased one, the
more reliable wins between two unerased copies (and between two erased ones),
and the byte leaves with the erased flag and reliability of its copy. The other
copy is discarded.

The reliability of a byte is the lowest reliability code of its symbols, and
each path's demapper forms that code as ``128 + 8 log2`` of the symbol's
log-likelihood ratio, weighted by the path's own amplitude over noise variance
from a running estimate over about 64 symbols. Two codes therefore compare the
likelihoods of the two copies, whatever the AGC has done to each path, and the
compare above needs no weight of its own. The scale and the estimate are
specified in the interface specification (Reliability) and the demapper notes.

A copy can still deliver byte i until its END or ABORT is at the head with all
its bytes taken. A copy that aborted early leaves the remaining bytes to the
other copy. The burst leaves END after P = m n bytes and then its verdict, or
ABORT once no copy can deliver another byte before P.

Verdict
~~~~~~~

After END the selector waits for the verdict of every copy that supplied at
least one byte and ended with END. These copies vote:

.. list-table::
   :header-rows: 1

   * - Votes of the copies that supplied bytes
     - Burst verdict
   * - any SLIPPED shown at a UW
     - SLIPPED
   * - otherwise any CLEAN
     - CLEAN
   * - otherwise any SLIPPED that no UW showed
     - SLIPPED
   * - otherwise (only UNVERIFIED)
     - UNVERIFIED

Frame sync sets the erased flag of a SLIPPED token that no UW showed. That is
one given at a blocked UW position or at a restart because the quality rule
failed, or a deferred one given at a restart. Such a copy may or may not have
slipped. Its bytes were weighed by the same short-window Es/N0 that failed the
rule, so where the quality was low the other copy's bytes won the choice, and
a verified copy therefore beats it. A slip shown at a UW is certain and
erases the burst whatever the other copy says, and a verified copy beats an
unverified one. A copy that supplied no byte does not vote, so its slip
erases nothing, and a copy that aborted or was cut in its bytes has no verdict and does not
vote either. The bytes are chosen before any verdict is known, so when one
copy is CLEAN and the other UNVERIFIED, the bytes taken from the unverified
copy still pass unchecked. Holding the bytes back until both verdicts are in
would take a buffer of a whole burst per path.

A path gives each verdict at the expected position of the next unique word,
blocked or not (UNVERIFIED or SLIPPED when that position is blocked). Only a
path that misses the unique word unblocked holds the burst's verdict until it
finds a later unique word or restarts, which can be a whole frame later.
When the other path still delivers, the selector does not wait that long. It counts the symbol pulses of ``sel_dil_symbol_o`` from the
cycle after END leaves, and once 104 have passed and the verdict of one
copy is in, it gives up the verdicts still missing. A path that still
delivers sends its verdict once the 64-symbol unique word after its END is
in, and its next START once the header after that is decoded. In the
top-level test ``one_path_frame_blocked`` (QPSK, 100 Msym/s) these came 52
and 157 symbols after the path's END (recorded in commit ``4ec288e``), so the
limit lies between the two with about 50 symbols of margin on each side. END leaves only after the last byte
of every copy, so the skew between the paths does not add to the wait.

A given-up verdict is flushed when it arrives, and one that is already at the
head of its control FIFO is taken instead. The burst's verdict is then the
verdict of the copy that is in (CLEAN, UNVERIFIED or SLIPPED), whether or not
that copy supplied a byte. We accept that the bytes of the copy whose verdict
was given up are not checked for a slip, because erasing the burst would erase
the good copy too.

While no copy's verdict is in, as when both paths lose the same unique word
or a copy alone loses it, the selector waits as a single path would, for the
verdicts of the next unique word found or of a restart. If the first verdict
comes after the limit, the count starts again from it, so the other path's
verdict, one skew later, is still taken. If the frame's backstop runs out
first, the deinterleaver reads the burst as erased and ignores the late
verdict. The force rule gives up a missing verdict at once, whatever the
count. The burst's verdict is then that of the copy that is in, or SLIPPED
when no copy's verdict is in.

With one path delivering, the verdict of every burst thus leaves within 104
symbols and three cycles of its END. In an all-BPSK frame, the tightest case,
the deinterleaver's backstop runs out about 157 symbols after the END of the
last burst, so the frame has every verdict before its backstop. Giving up a
verdict is not counted as an overflow. The wait runs to the limit even when
the verdict that is in is SLIPPED and already decides the burst.

For verification, let e be the cycle in which END is on ``sel_dil_tok_o``
and t the cycle of the 104th pulse on ``sel_dil_symbol_o`` after e, counting
from e + 1. A verdict presented at a path's input in cycle t - 2 or earlier is
taken. When another copy's verdict was presented in cycle t - 4 or earlier, a
verdict presented in cycle t - 1 or later is given up and the burst's verdict
is on ``sel_dil_tok_o`` in cycle t + 2. When the first verdict in is presented
in cycle f later than t - 4, the count starts again and the pulses are counted
from cycle f + 5, with the same rule from there.

Header mismatch
~~~~~~~~~~~~~~~

Two STARTs with the same key and different descriptors (n, p, m, D or
modulation) mean that one header passed its CRC with errors, and the selector
cannot tell which. It sends MISSING with path 0's descriptor, flushes both
copies and pulses ``header_mismatch``. The flushed bytes are not late bytes. We
prefer the cost of a missing burst, ceil(n/D) erasures per codeword, to the
risk of placing wrong bytes unerased. A MISSING carries the flywheel's guess of
the code, so a MISSING against a START is not a mismatch.

Aborts
~~~~~~

.. list-table::
   :header-rows: 1

   * - Copies
     - Output
   * - one copy alone, aborted after c bytes
     - START, c bytes, ABORT
   * - matched, one aborted after c bytes, the other ends
     - P bytes (after byte c from the other copy alone), END, the verdict
       of the copies that supplied bytes and ended
   * - matched, both aborted after c0 and c1 bytes
     - START, max(c0, c1) bytes, ABORT
   * - START against MISSING, the START aborted
     - START, c bytes, ABORT

A burst that leaves with ABORT is never present in the deinterleaver, so the
bytes sent before it only fill the write path. We still send them to keep one
rule for every burst.

Force rule and overflow
-----------------------

A path's buffer is at the force level when its byte FIFO holds 176 bytes or
more, or its control FIFO 12 entries or more. The selector then stops waiting
for the other path wherever it waits:

- When it decides a head of the full path, the other path is absent (rule 4
  above).
- When it waits for a byte of another copy, that copy is cut, its remaining
  tokens of the burst are flushed, and its remaining bytes are late bytes.
- When it waits for another copy's verdict, a verdict not yet at its FIFO
  head is given up as under Verdict, and is flushed when it comes.

Each forced step pulses ``overflow``. Overflow pulses that meet in one cycle
are queued and leave one a cycle.

The force rule drains a full path only where the selector waits for the other
one. Nothing is forced while the selector sends the other path's copy at that
path's pace, or while it flushes copies of both paths, which share one flushed
byte a cycle. A path that fills its byte or control FIFO meanwhile reaches the
input drops and cuts above. The testbench reaches each of them from the ports
with paths that send one token a cycle.

In normal operation the two paths deliver their bytes at the same rate, so the
byte FIFO of the leading path holds about the skew. A skew of up to 160 bytes
leaves a margin of 16 bytes for the pipeline and never forces. The timeout is
therefore clamped at 160, and larger register values act as 160. Were it not,
a copy matched at a skew of 176 bytes would be cut by the force rule at its
first byte.

Symbol pulses
-------------

``sel_dil_symbol_o`` drives the deinterleaver's backstop and the verdict
timer. It repeats path 0's symbol pulse one cycle later. When path 0 has given
no pulse for 1,024 cycles, path 1's pulses are passed instead, until path 0
pulses again. One path is passed at a time, so no symbol is counted twice.
For verification, a pulse of path 1 in cycle c is passed (on
``sel_dil_symbol_o`` in cycle c + 1) when path 0 gave no pulse in cycles
c - 1,024 to c. Reset acts as a pulse of path 0 in its last cycle.

A symbol at 1 Msym/s lasts 400 cycles (500 with an inserted sample), so path 1
never stands in while path 0 runs. When path 0's samples stop, the count
pauses for 1,024 cycles and then goes on at path 1's rate. The pause is 256
symbols at 100 Msym/s and under three at 1 Msym/s, and the backstop of the
open frame runs out that much later. When both paths stop, nothing is counted.

Report and events
-----------------

A selection report leaves in the cycle of the burst's last token (verdict,
ABORT or MISSING).

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``desc``
     - descriptor of the selected stream (START's, or MISSING's)
   * - ``copy``
     - ``SEL_COPY_NONE`` when no byte was taken, ``PATH0`` or ``PATH1`` when
       all bytes came from one path, ``MIXED`` otherwise
   * - ``path0_bytes``, ``path1_bytes``
     - bytes of the burst taken from each path
   * - ``late_bytes``
     - late bytes dropped since the previous selection report, saturating at
       2,047

Late bytes belong to bursts that have already left, so they are reported with
the next report that follows the drop. How they split between two consecutive
reports depends on arrival times, and only their sum over all reports
(together with the ones still pending) is exact.

.. list-table:: Event pulses
   :header-rows: 1

   * - Event
     - Pulse
   * - ``late_byte``
     - one per late byte dropped (only one path flushes in a cycle)
   * - ``header_mismatch``
     - one per pair of STARTs with different descriptors
   * - ``overflow``
     - one per input drop, input cut and forced step
   * - ``absent``
     - one per burst that left with a path absent

Every token of a burst at the output carries the burst's descriptor, bytes
included, and control tokens carry zero data, erased flag and reliability.

Pipeline and throughput
-----------------------

A token is registered at the input, pushed into its FIFO in the next cycle,
decided and chosen from the FIFO heads, and registered at the output. The
shortest path from a token at the input to the output is three cycles. The
byte choice, the pops of both copies and the output register close in one
cycle, so a matched burst leaves at one byte a cycle whenever both copies are
waiting. A burst takes three cycles beyond its bytes (START, END and the
verdict), and the next START can follow its verdict in the next cycle. A late
head costs one more cycle to drop. Paths that send a byte every cycle without
gaps can therefore fill the buffer through this overhead alone. Real paths send
at most one byte in eight cycles.

The byte path is the FIFO read mux (192 to 1 on 17 bits), an 8-bit compare
of the byte count, the 9-bit choice compare and the pop enables. The head
decision takes the control FIFO read mux (16 to 1), a 16-bit key subtract, a
12-bit frame subtract for the late test and the descriptor compare, which run
side by side, so no stage needs more than one add in series. The force levels
are registered.

Synthesis
~~~~~~~~~

The unit run of ``make synth`` (``syn/synth.sh bgl_div_select``) on
``f7964be``, where the FIFO depths are parameters, gave 42,715 cells and a
worst setup slack of +933.1 ps at the defaults, and 32,082 cells and
+970.9 ps with ``BYTE_DEPTH=128`` (implementation notes, Layout). The run on
``a94a4f0`` came to 42,452 cells (area 6,278) with a worst setup slack of
1,026 ps against the 2,500 ps clock at the slow corner, before placement,
with no latch, no memory over 4,096 bits and no check problem. Its worst path
runs from the timeout configuration through the head decision to the count of
a control FIFO. Most of the cells are the two buffers in flops and their read
multiplexers.

Reset and configuration
-----------------------

Reset clears both buffers, the readers, the last key and the report state. The
deinterleaver is reset with it, so the half burst it may have been sent is
dropped there. Tokens are taken from the first cycle after reset. The timeout
is sampled every cycle and applies to the next head decision.

Checkers
--------

``bgl_div_select_sva`` is bound to the unit (file list ``dv/sva/div.f``). It
checks:

- the grammar of each input stream and of the output stream (START, P bytes,
  END and a verdict, START and fewer bytes and ABORT, or MISSING alone), with
  the byte count and the descriptor repeated by END, ABORT and the verdict
- that no output burst is late against the one sent before it, so bursts leave
  in key order and never twice
- that every byte popped from a byte FIFO is sent, is the discarded twin of the
  byte sent, or is flushed, that every byte sent was popped in the cycle before
  from the copy the choice rule names, and that at most one flush pops a byte
  in a cycle
- that no FIFO is popped while empty
- that a report comes with each verdict, ABORT and MISSING and never
  otherwise, with the descriptor of the token, byte counts that add up to the
  bytes of the burst, and a copy field that agrees with them
- that ``sel_dil_symbol_o`` is path 0's pulse of the cycle before, or path
  1's after 1,024 cycles without a pulse of path 0
- that the verdict of a burst leaves within 109 symbol pulses counted while
  the verdict of one of its copies is in (104 and the pulses of the cycles
  the give-up takes)
- that a burst whose START has left sends its last token within
  2 (P + 2) + 4 cycles while both paths present a token at least every
  second cycle
- known values on every output

``bgl_div_select_input_sva`` is bound to each input. It checks that neither
FIFO is pushed when full and that each END or ABORT entry carries the number
of bytes its burst put into the byte FIFO. In the top-level builds
``bgl_fifo_sva`` is also bound to all four FIFOs and checks their order
against a reference copy. The formal proofs of the selector are described
under Formal proofs.

Measured selection gain
-----------------------

We measure the gain of the byte choice with ``make diversity-gain``. Both
paths receive the same traffic through independent noise. Path 1 has its own
carrier phase and frequency offset and arrives 37.3 symbols after path 0. The
samples of each Es/N0 pair are run three times through the diversity build:
with path 1's input held invalid (path 0 alone), with path 0's input held
invalid (path 1 alone), and with both. The chain, the deinterleaver and the
decoder are therefore the same in all three runs. Each run carries six frames
of RS(64,32) with m = 2 and D = 4 (48 codewords) after the frames that cover
lock, at roll-off 0.20 with a 50 ppm clock offset, and each pair is defined
for three seeds (144 codewords per run in all). We chose the first five pairs
before the first run from the theoretical symbol error rate and the measured
implementation loss, for tens to hundreds of errors on each path alone. Three
more pairs exercise the rest of the choice:

- ``qpsk_7_9_erase`` and ``psk8_12_12_erase`` set ``DEMAP`` to 136 (an LLR of
  2), which erases a fifth or so of the bytes of a path at 7 dB, so that the
  choice of the unerased copy is taken often.
- ``qpsk_11_8_fade`` has path 0 at 11 dB fade by 6 dB over the second quarter
  of every traffic payload, with the noise going on, so that the ingest does
  not tag it blocked (the run checks that no blockage is counted).

Symbol errors are counted at the data output. They are the corrected and
erased bytes that TUSER gives for each decoded codeword, and the wrong data
bytes of each failed codeword. The last is a lower bound, because the parity bytes of a
failed codeword are not delivered. The selected stream must have fewer symbol
errors than the better path alone, and each seed's test holds it to that on
its own.

All eight pairs, three seeds each, were run on ``b8496c1``. The breakdown of
that run into corrected, erased and failed bytes was not recorded, and its
results file (``build/div_gain/results.md``) is not in the tree, so these
figures cannot be checked against it.

.. list-table:: Symbol errors summed over three seeds, ``make diversity-gain`` on ``b8496c1``
   :header-rows: 1

   * - Pair
     - Path 0 alone
     - Path 1 alone
     - Selected
   * - ``qpsk_7_7``
     - 973
     - 924
     - 348
   * - ``qpsk_7_9``
     - 884
     - 160
     - 65
   * - ``qpsk_6_10``
     - 1,604
     - 75
     - 50
   * - ``psk8_12_12``
     - 812
     - 821
     - 308
   * - ``psk8_11_14``
     - 1,355
     - 170
     - 106
   * - ``qpsk_7_9_erase``
     - 2,989
     - 610
     - 161
   * - ``psk8_12_12_erase``
     - 2,890
     - 2,867
     - 746
   * - ``qpsk_11_8_fade``
     - 650
     - 443
     - 106

The selected stream has fewer symbol errors than the better path alone in
every pair and in every seed (14 to 267 per seed against 20 to 930). Three
seeds give only a first idea of the spread. One seed of a pair took 20 minutes
to an hour of wall time on a loaded machine.

The selector RTL of ``b8496c1`` differs from the present one only in the
skew FIFO depth parameters (``BYTE_DEPTH``, ``CTRL_DEPTH``), whose defaults
give the same depths, force levels and timeout clamp. The paths ahead of the
selector have changed since (the two-window blockage entry, the carrier seed
wait, the timing envelope and the held carrier lock detector among others),
and the pairs were not run again.

We compare likelihoods and not the raw distance after the AGC, because the
AGC normalizes signal plus noise, so the same distance means a larger
likelihood on the stronger path. The raw distance gave 32 symbol errors
against 20 on path 1 alone at 6 and 10 dB in a single-seed run of ``make
diversity-gain`` (commit not recorded).

``diversity/top::unequal_esn0`` (``make targets``) runs QPSK at 9.0 and
10.5 dB on the two paths and requires fewer symbol errors in the selected
stream than on either path. It counted 25 on path 0, 1 on path 1 and 0 in
the selected stream. Its commit was not recorded.

Limits
------

- A skew of more than 160 bytes between the paths can force decisions, and
  then one path's copies are cut or late until the skew falls again.
- When both paths fall silent, the last head (often a MISSING) waits until
  either path sends again. The deinterleaver's backstop closes the frame if
  the silence lasts. A copy that stops in the middle of its bytes holds the
  burst in the same way until the force rule cuts it.
- The bytes of a copy whose verdict was given up are passed unchecked when the
  other copy vouches for the burst, and so are the bytes of an unverified copy
  matched with a verified one, so an undetected slip of that copy reaches the
  decoder as errors.
- A verdict later than 104 symbols after its END is given up even from a
  healthy path when the other copy's verdict is in. Frame sync's verdict
  latency, about 52 symbols, keeps well inside that.
- A lone copy whose next unique word is lost holds the selector, and with it
  the other path's later bursts, until its verdict comes or the force rule
  cuts it.
- After a long gap on both paths, a transmitted frame counter that lands 1 to
  15 frames behind the last one sent makes both copies late until the counter
  passes it, as in the deinterleaver.
- A header error that passes the CRC on one path is caught only if the other
  path decoded the same burst.
- The force rule protects the buffers only while the selector waits, so paths
  that send one token a cycle can still lose bytes, bursts or MISSING tokens at
  the input. We have not shown that paths at their real rate of one byte in
  eight cycles never do.
- A slip shown at a unique word on a copy that supplied any byte erases the
  whole burst, also when it comes from a path whose loop ran on noise through
  a fade.
