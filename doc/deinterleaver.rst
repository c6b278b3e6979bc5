Deinterleaver
=============

The deinterleaver takes the byte token stream from frame sync (or from the
diversity selector) and delivers the codewords of each interleaver frame in
codeword order to the RS decoder. It has two banks of 32 KiB. One bank takes
the open frame while the other is drained, and the banks swap when the drain is
complete. A frame that finds no free bank is dropped whole. Every byte and
erasure flag of a frame that got a bank leaves exactly once, in codeword order,
whatever the codes of the frames around it.

The input never stalls. The output is a valid/ready stream of one byte per
cycle, and backpressure on it costs no throughput once it is released.

The unit is ``bgl_deinterleaver`` with four submodules.

==============================  ==================================================
Submodule                       Contents
==============================  ==================================================
``bgl_deinterleaver_write``     token pipeline, frame identity, burst bookkeeping
                                and the backstop
``bgl_deinterleaver_pack``      packing of bytes into RAM words
``bgl_deinterleaver_bank``      one bank of four macros and its port mux
``bgl_deinterleaver_read``      read walk, RAM read stages and skid buffer
==============================  ==================================================

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 16 56

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset, already synchronized.
   * - ``symbol_i``
     - in
     - 1
     - One-cycle pulse per symbol received by frame sync, blocked or not. In
       the diversity build the selector's symbol output, which is path 0's
       pulse or path 1's while path 0 is silent. Used by the backstop only.
   * - ``tok_valid_i``
     - in
     - 1
     - A token is presented. There is no ready.
   * - ``tok_i``
     - in
     - ``token_t``
     - Token. Reliability and modulation are not used.
   * - ``cw_valid_o``
     - out
     - 1
     - A codeword byte is presented.
   * - ``cw_ready_i``
     - in
     - 1
     - The decoder takes the byte.
   * - ``cw_o``
     - out
     - ``cw_beat_t``
     - Byte, erasure flag, ``cw_first``, ``cw_last``, ``frame_first``, n and p.
   * - ``frame_overflow_o``
     - out
     - 1
     - One-cycle pulse per frame dropped for lack of a bank.
   * - ``burst_dropped_o``
     - out
     - 1
     - One-cycle pulse per burst start of a frame that is already closed.
   * - ``busy_o``
     - out
     - 1
     - A bank holds or drains a frame, or bytes are still in the output
       pipeline.

Memory organisation
-------------------

A bank is four ``fakeram7_2048x39`` macros behind ``bgl_ram_sp``, 8,192 words
in all. A word holds four bytes, their four erasure bits and three spare bits
that are written as zero and never read. Frame byte j sits in word j / 4 at
byte j mod 4, and the top two bits of the word address select the macro.

Within a frame byte j = b·P + position, so a frame occupies D·P bytes, at most
16 · 2,040 = 32,640. A bank is written only while it holds the open frame and
read only while it is drained, so each macro has one user at a time. The port
mux in ``bgl_deinterleaver_bank`` gives the read side the macros while the bank
is in the read state and the write side otherwise.

Each bank keeps the parameters of its frame (n, p, C = m·D, P = m·n) and the
burst-present mask. They are loaded when the frame closes, and the read side
copies them when it starts the drain.

Write side
----------

Tokens pass an input register and a stage that forms P = m·n and C = m·D, so
the frame identity decision sees registered values. Every control decision is
made two cycles after the token is presented, and the event pulses follow one
cycle later.

A burst is accepted when its start belongs to the open frame and the frame has
a bank. From then on its bytes are written at b·P, b·P + 1 and so on, and bytes
past the P-th are ignored. The burst end sets the burst's present bit if
exactly P bytes were received. A slipped verdict clears the present bit, and an
aborted burst never sets it. A burst that is not present is read as erased. An
unverified verdict (its next unique word was blocked and the quality held)
acts exactly as a clean one, so the burst is read as received.

Write packing
~~~~~~~~~~~~~

The macros have no byte write mask, so bytes are collected in a word register
and whole words are written. A word is written when its last byte (byte 3)
arrives and when a burst ends with a partly filled word. Only received bytes
are written, and a missing burst costs no write cycle.

When P is not a multiple of four, the word at the end of burst b also holds the
first bytes of burst b + 1. The word register keeps that word after the end of
burst b. If burst b + 1 follows, its first bytes are merged into the register,
so the bytes of burst b are written again unchanged. If another burst follows,
it starts a fresh word, and the stale bytes in it belong to a burst that is not
present. An aborted burst is not flushed, because its bytes are never read.

The last write of a burst reaches the RAM two cycles after its end token is
decided. A frame closes at the earliest on the token after that end, and the
read side issues its first read two cycles after the close, so the read never
overtakes a write.

Frame identity
~~~~~~~~~~~~~~

The deinterleaver decides frame identity from the frame counter and the burst
index alone. It remembers the counter of the last frame, its highest burst
index and whether that frame is still open. A frame counter 1 to 15 behind the
last one belongs to a closed frame. A burst start is handled as follows:

- A start of a closed frame (the last frame after it closed, or a counter 1
  to 15 behind it) is dropped and counted on ``burst_dropped_o``.
- A start of the open frame whose index is not above the last index closes
  the frame, and the burst is dropped and counted.
- A start of the open frame with a higher index is the next burst of that
  frame.
- Any other start closes the open frame and opens a new one with the
  parameters of its own header, whatever its burst index.

A missing-burst token of the open frame counts as the verdict of that burst
and raises the last index. A missing-burst token with a new counter closes the
open frame and opens the new frame without a bank, because its descriptor comes
from the flywheel and can carry the old code. The new frame takes a bank, and
its parameters, at its first burst start, and keeps the verdicts of the missing
bursts. This is what keeps a frame readable on time when burst 0 is lost at a
code change. A frame that sees only missing bursts never takes a bank and
delivers nothing.

Clean, unverified, slipped and abort verdicts apply only to the open frame. A
verdict for a frame that has closed is ignored. Frame sync sends the verdict of
a burst before any token of a later burst. It decides the verdict at the
expected position of the next unique word, blocked or not. Only when that
unique word is missed unblocked does the verdict come from the next unique
word found, and the missing-burst tokens of the words missed meanwhile follow
it. The normal stream therefore never loses a verdict, and a frame never
closes on a later frame's token while one of its verdicts is outstanding.

Readable rule
~~~~~~~~~~~~~

A frame becomes readable when it closes, or as soon as every one of its D
bursts has a verdict (clean, unverified, slipped, missing or abort). The end
token of a burst is not a verdict. A slip in the last burst of a frame is only
known at the next unique word, so the frame waits for it and the slipped burst
leaves as erasures instead of errors. This holds at D = 1 and for a blocked
next unique word too, whose verdict comes at its expected position. A frame
with all its verdicts is closed, so a later start of the same frame is
dropped.

Backstop
~~~~~~~~

The backstop closes an open frame whose stream has stopped. It counts the
pulses on ``symbol_i`` from the token that opened the frame and closes the
frame once D · (160 + 8P) pulses have been counted, the length of the frame if
every burst were BPSK. Frame sync gives one pulse per symbol it receives,
blocked or not, so the count follows the symbol rate and the backstop holds at
every rate from 1 to 100 Msym/s.

The count starts at the token that opens the frame, a burst start or a
missing-burst token with a new frame counter. The first burst start of a frame
opened by a missing burst reloads the limit from its own parameters but does
not restart the count.

- A frame opened by the start of burst 0 gets the verdict of its last burst at
  the next unique word. With every burst in BPSK that is about 100 symbols
  before the limit, and earlier with any other modulation.
- In lock, the missing-burst token of a lost burst 0 waits behind the verdict
  of the previous frame's last burst, which comes only at the unique word of
  burst 1. A frame opened that way starts its count a burst late and gets its
  last verdict well before the limit.
- When the unique word after the last burst is missed unblocked, the verdict
  comes a burst later, and for an all-BPSK frame the backstop closes the frame
  first. A blocked one gives the verdict at its position, well before the
  limit.

A burst that has ended but has no verdict when its frame is closed early, by
the backstop or by another frame, is read as erased, because its rotation was
never checked. In the single-path build this costs ceil(n/D) erasures per
codeword, as a lost burst does. In the diversity build the selector gives a
burst its verdict within 104 symbols of the burst's end whenever one path
still reports it, so the backstop finds a burst without a verdict only when
neither path could check it in time, as in the single-path build. A verdict
that arrives after its frame has closed is ignored.

In the diversity build the pulses on ``symbol_i`` come from path 1 once path
0 has been silent for 1,024 cycles, so a frame is still closed when path 0's
samples stop, at most 1,024 cycles of path 1's symbols late.

For verification, let t be the cycle in which the opening token is presented
on ``tok_i``. Pulses are counted from cycle t + 1, and the frame is closed in
the third cycle after the cycle of the pulse that completes the count. When
the first burst start of a frame opened by a missing burst changes the
parameters, the frame is never closed earlier than five cycles after that
start is presented.

A token of a new frame (a burst start, or a missing-burst token with a new
counter) that is presented in the cycle after that pulse is decided in the
cycle of the close. The frame is then closed once, with the verdicts it has,
and the new frame opens, exactly as when the token comes a cycle earlier or
later.

Overflow
~~~~~~~~

A frame that needs a bank and finds none is dropped whole and counted once on
``frame_overflow_o``. Its later bursts are ignored without further counts, and
it still follows the identity rules, so a late burst of it is dropped and
counted once it has closed. A frame that missed a bank never takes one later,
even when a bank frees in mid-frame.

A bank is released when its last read is issued, and at most seven bytes of
its frame are then still in the read pipeline. For verification, a burst
start that needs a bank finds the other bank free if the last byte of the frame held there
left before the start token was presented, and busy if more than 16 bytes of
that frame were still to leave. In between either can happen, and the overflow
pulse says which.

Read walk
---------

The read side walks codeword c from 0 to C − 1 and, within it, byte i from 0 to
n − 1 at frame address i·C + c. The address advances by C, so no multiply or
divide is needed. The burst of the address is kept beside it with the address
of the next burst boundary. When an advance reaches the boundary the burst
index goes up by one and the boundary by P. D ≤ n gives C ≤ P, so one step
never crosses two boundaries. At the next codeword the address restarts at
c + 1 in burst 0.

Each beat carries the byte and its erasure flag, ``cw_first`` on byte 0,
``cw_last`` on byte n − 1, ``frame_first`` on every byte of codeword 0, and n
and p. The decoder receives all n bytes of each codeword, data first. A byte of
a burst that is not present leaves as 0x00 with its erasure flag set, so stale
RAM contents never reach the output.

Pipeline and throughput
~~~~~~~~~~~~~~~~~~~~~~~

- Walk: address, burst and boundary, and the macro enable and address.
- RAM read: the macro output is selected by bank and macro.
- Output word register: the selected word is registered before use.
- Byte select into a four-entry skid buffer, then a registered output stage.

A read is issued only when the skid buffer has room for it and for every read
still in flight, so no beat is ever refused. With ``cw_ready_i`` high the
output carries one byte per cycle within a frame and across a bank swap when
the next frame is already readable. After a stall the walk resumes in the cycle
after the first byte is taken, and the four entries cover the two stages behind
it, so the output does not bubble.

Events and status
-----------------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Output
     - Behaviour
   * - ``frame_overflow_o``
     - Pulses three cycles after the burst start that found no bank.
   * - ``burst_dropped_o``
     - Pulses three cycles after a dropped burst start. Missing, verdict and
       byte tokens of closed frames are ignored without a pulse.
   * - ``busy_o``
     - Registered. High while a bank is not free or the read pipeline holds a
       byte. A frame without a bank does not set it.

Reset clears both banks, the open frame and the output pipeline. The contents
of the RAM are not cleared and need not be, because only present bursts are
read from it. A token is accepted in the first cycle after reset.

Checkers
--------

Three bound checkers run in every simulation of the unit.

- ``bgl_deinterleaver_sva`` checks the output handshake (a beat is held under
  backpressure), known outputs, the bank state order, that the write side never
  writes a bank in the read state, the code of every burst start against the
  header validity rules and of every frame entering a bank (p < n, C ≤ P,
  P ≤ 2,040). It keeps a shadow of every received byte and checks that each
  frame byte is written at most once per frame, that each read is at
  i·C + c in codeword order with exactly one pass per frame, that an idle read
  walk takes up a readable bank at once, that no byte of
  a present burst is read before it was written, and that each output beat
  equals the shadow byte, or 0x00 erased, in the order of the reads.
- ``bgl_deinterleaver_read_sva`` checks the skid buffer credit and that the
  incremental burst index and boundary always bracket the address.
- ``bgl_deinterleaver_write_sva`` checks the parameters taken by each frame,
  that a later burst carries the code of its frame, that no two banks close
  in one cycle, that a start or missing burst of a new frame closes the live
  frame and its bank, that the backstop count moves only with a symbol pulse,
  that its limit is D · (160 + 8P) of the frame, that the backstop never
  closes a frame below that count, that an expired backstop closes the frame
  and its bank whatever token is decided in the same cycle, that the write
  side holds at most one bank and only for the open frame, and that a frame
  closed early carries no present burst without a verdict. Two frames can
  close in one cycle, when a new frame's missing burst 0 with D = 1 closes
  the open frame and completes the new one, which has no bank. Its cover
  points count the tokens of a new frame decided one cycle before, in and
  one cycle after the cycle of a backstop close.

Testbench
---------

The bench in ``dv/tests/dil`` has a transaction model written from the rules
above, a stream generator and a scoreboard. The model answers "either" for a
bank race inside the window given under Overflow, and the bench then reads the
outcome from the overflow pulse. The random streams give every fifth clean
burst (by frame counter plus burst index) an unverified verdict instead. The
driver holds tokens back from the 8-cycle window around a backstop instant, so
the model never has to guess it. The two ``backstop_meets`` tests lift the
hold, because a new frame's token closes the frame on either side of the
instant. The random streams can also hold a frame open, with one burst that
gets no token or a last burst that gets no verdict, and then present the next
frame's first token one cycle before, at or one cycle after that frame's
backstop instant. The bench reads the backstop of the write side in the cycle
in which each such token is decided and logs how many met it on each side.
The scoreboard checks every beat against the model, fails a beat of a
frame the model does not yet hold readable, fails when the model holds a
readable frame and no beat leaves in 256 ready cycles plus two symbol
periods, and checks each event pulse against the token that caused it.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Test
     - Msym/s
     - Covers
   * - ``basic_frames``
     - 1
     - three codes, one byte per cycle within every frame
   * - ``throughput_bank_swap``
     - 1
     - two readable frames of different codes leave in consecutive cycles
   * - ``burst_events``
     - 1
     - missing, slipped, aborted, repeated and late bursts, a frame opened late,
       a frame opened by a missing burst with the old code
   * - ``last_burst_verdict``
     - 1
     - with D = 16, n = 255 and m = 8, no byte leaves in the 25,600 cycles
       before the slip of burst 15 is reported, and then burst 15 leaves
       erased
   * - ``code_change_first_burst_lost``
     - 1
     - burst 15 of one frame and burst 0 of the next lost at a change of n, and the
       second frame is readable on its last verdict and costs at most ⌈n/D⌉
       erasures per codeword
   * - ``code_change_while_draining``
     - 1
     - new codes fill one bank while the other drains under backpressure
   * - ``overflow_drops_whole_frame``
     - 1
     - two frames dropped while the output is stalled, a later frame accepted
   * - ``backstop_closes_silent_frame``
     - 1
     - a silent frame closes at its backstop and not before, and a late burst of
       it is dropped
   * - ``backstop_silent_frame_10msym``
     - 10
     - the same at 10 Msym/s
   * - ``backstop_silent_frame_100msym``
     - 100
     - the same at 100 Msym/s
   * - ``backstop_burst_without_verdict``
     - 10
     - burst 0 ends and its verdict never comes, so the backstop closes the
       frame and the burst is read as erased
   * - ``next_frame_closes_unchecked_burst``
     - 1
     - burst 1 ends and the next frame starts before its verdict, so burst 1
       is read as erased and burst 0 with its verdict as received
   * - ``verdict_after_backstop_ignored``
     - 100
     - a clean verdict after the backstop has closed the frame leaves the
       burst erased
   * - ``verdict_before_backstop_kept``
     - 10
     - a clean verdict four symbols before the backstop keeps the burst
   * - ``unverified_read_as_received``
     - 1
     - an unverified burst is read as received and a slipped one as erased
   * - ``unverified_depth_one``
     - 1
     - D = 1, the frame is read only after its burst's unverified verdict, 66
       symbols after its end
   * - ``unverified_last_burst``
     - 1
     - D = 4, the same for the last burst of the frame
   * - ``backstop_opened_by_missing``
     - 10
     - a frame opened by a missing burst 0 whose first start changes the code
       closes on the limit of the new code, counted from the missing token
   * - ``backstop_meets_next_start``
     - 10
     - RS(60,44) with D = 3, bursts 0 and 2 received and burst 1 without a
       token, and the next frame's first start presented in each cycle from
       three before to three after the backstop instant, so both frames leave
   * - ``backstop_meets_next_missing``
     - 10
     - the same with the next frame opened by a missing burst 0
   * - ``missing_closes_and_completes``
     - 1
     - an open frame of D = 2 and then the next frame's missing burst 0 with
       D = 1, so the open frame leaves with its bank closed once and the new
       frame, complete without a bank, leaves nothing
   * - ``reset_mid_traffic``
     - 1
     - reset while frames fill and drain, and a burst start in the first cycle
       after reset
   * - ``random_events``
     - 100
     - 60 short frames with all burst events and random backpressure
   * - ``random_tiny_frames``
     - 100
     - 300 frames of a few codewords, so bank races are frequent
   * - ``random_long_stalls``
     - 100
     - large frames and code changes under stalls of up to 10,000 cycles
   * - ``random_backstop``
     - 100
     - gaps longer than the backstop inside frames
   * - ``random_backstop_meets_token``
     - 100
     - 50 frames, three in five held open, each followed by the next frame's
       first start or missing burst one cycle before, at or one cycle after
       the backstop instant, and at least two meetings of each kind
   * - ``random_ready_high``
     - 100
     - one byte per cycle within every frame of a random stream

The directed tests give a symbol pulse every 400, 40 or 4 cycles for 1, 10
and 100 Msym/s, and the random tests one every three to five cycles.

Every test runs from random initial state with a cycle watchdog. The tests run
with ``pytest dv/tests/dil``. The three tests of the verdict at an early close
and the three of the unverified verdict are in ``test_dil_verdict.py``.

Limits and what is not covered
------------------------------

- A frame whose input samples stop altogether (on both paths in the
  diversity build) gets no pulses and is closed only by the next frame or a
  reset.
- A verdict that arrives after its frame has closed is ignored, and the burst
  was read as erased. Frame sync sends each verdict before any token of a
  later burst, so this happens only when the backstop runs out first (see
  Backstop). A good burst of an all-BPSK frame whose next two unique words are
  missed is then erased.
- A frame counter 1 to 15 behind the last frame is taken as closed. After a
  long blockage the transmitter's counter can land there by chance (15 in
  4,096), and up to 15 frames are then dropped and counted until the counter
  moves past.
- A burst start that repeats the index of a burst already reported missing
  closes the frame.
- A frame that got no bank stays dropped even if a bank frees before its end.
- The bench checks the rules at the unit ports only. The unit meets 400 MHz
  on ASAP7 in its unit run of ``make synth`` on ``15898d7`` and in its layout
  by ``make pnr`` on ``b8496c1`` (implementation notes, Results and Layout
  results). The worst path of the synthesis run goes from the frame depth and
  close decision into the frame parameters written into the bank, and the
  worst path of the layout from a bank state flop to a macro's chip enable.
