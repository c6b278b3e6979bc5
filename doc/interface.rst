Bargello-BDM interface specification
=====================================

Bargello-BDM demodulates a continuous forward carrier of PSK bursts, decodes the
cross-burst Reed-Solomon code and delivers the data bytes with their codeword
status. Everything here is visible at the ports and registers, and it is meant
to be enough to build a reference model and a testbench without reading the
RTL.

The block runs on one clock (400 MHz in the target technology) and one
active-low asynchronous reset. The single-path build has ``NUM_PATHS = 1``. The
diversity build has ``NUM_PATHS = 2``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 6 14 52

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset. It is released inside the block through
       a two-flop synchronizer.
   * - ``s_axis_sample_tvalid``
     - in
     - NUM_PATHS
     - Sample valid, one bit per path.
   * - ``s_axis_sample_tready``
     - out
     - NUM_PATHS
     - Low during reset and in the first cycle after it, high otherwise.
       Samples are never stalled.
   * - ``s_axis_sample_tdata``
     - in
     - 32 x NUM_PATHS
     - Per path, I in bits [11:0] and Q in bits [27:16], two's complement.
       The other bits are ignored.
   * - ``time_tick_i``
     - in
     - 1
     - One-cycle pulse per microsecond of the time base. Each cycle in which
       it is high is one tick.
   * - ``m_axis_data_tvalid``, ``m_axis_data_tready``
     - out, in
     - 1
     - Decoded data byte handshake. The consumer may hold ``tready`` low for
       any time.
   * - ``m_axis_data_tdata``
     - out
     - 8
     - One data byte. Only the k = n - p data bytes of a codeword are sent.
   * - ``m_axis_data_tuser``
     - out
     - 24
     - Codeword status, valid and constant on every byte of a codeword
       (see below).
   * - ``m_axis_data_tlast``
     - out
     - 1
     - Last data byte of a codeword.
   * - ``m_axis_report_tvalid``, ``m_axis_report_tready``
     - out, in
     - 1
     - Report packet handshake.
   * - ``m_axis_report_tdata``
     - out
     - 32
     - Report beat, four beats per packet.
   * - ``m_axis_report_tlast``
     - out
     - 1
     - Last beat of a report packet.
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave with a 12-bit address and 32-bit data. The channels are
       ``aw`` (``awvalid``, ``awready``, ``awaddr``, ``awprot``), ``w``
       (``wvalid``, ``wready``, ``wdata``, ``wstrb``), ``b`` (``bvalid``,
       ``bready``, ``bresp``), ``ar`` (``arvalid``, ``arready``, ``araddr``,
       ``arprot``) and ``r`` (``rvalid``, ``rready``, ``rdata``, ``rresp``).
       The protection bits are ignored.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, the OR of the enabled interrupt status bits, one
       cycle after the status.

Samples and symbols
-------------------

The input carries four samples per symbol. A lower symbol rate only spaces the
sample valids further apart, and the block holds no symbol rate setting. Symbol
rates from 1 to 100 Msym/s are supported, so between one sample in 100 cycles
and one per cycle is valid.

All constellations are subsets of one 8PSK grid. A symbol with label k is sent
as A exp(j k pi/4), with k counted counter-clockwise. The first bit of a symbol
is the most significant bit of its label.

.. list-table::
   :header-rows: 1

   * - Modulation
     - Bits to k
   * - BPSK
     - 0 to 0, 1 to 4
   * - QPSK
     - 00 to 0, 01 to 2, 11 to 4, 10 to 6
   * - 8PSK
     - 000 to 0, 001 to 1, 011 to 2, 010 to 3, 110 to 4, 111 to 5, 101 to 6,
       100 to 7

Bursts
------

Bursts follow each other with no gap. Each burst is a 64-symbol unique word
(UW), a 96-symbol header and a payload.

Unique word
   64 BPSK symbols. The pattern is ``0x49C5E51841FAB377``, sent from bit 63
   down to bit 0, with a 0 bit sent as +1 and a 1 bit as -1.

Header
   48 bits h[47:0], sent as four extended Golay(24,12) codewords of BPSK
   symbols, a 0 bit as +1 and a 1 bit as -1. Codeword g (0 to 3, in sending
   order) carries the 12 information bits h[47-12g : 36-12g]. A codeword c is
   the information in c[23:12], the remainder of info(x) x^11 divided by
   x^11+x^10+x^6+x^5+x^4+x^2+1 in c[11:1], and the even parity of c[23:1] in
   c[0]. Bit c[23] is sent first.

.. list-table:: Header fields
   :header-rows: 1

   * - Bits
     - Field
     - Coding
   * - 47:46
     - modulation
     - 0 BPSK, 1 QPSK, 2 8PSK, 3 invalid
   * - 45:38
     - n
     - RS codeword length in bytes
   * - 37:32
     - p
     - parity bytes, 2 to 32
   * - 31:29
     - m
     - codewords per burst, minus one
   * - 28:25
     - D
     - interleaver depth in bursts, minus one
   * - 24:21
     - b
     - burst index in the interleaver frame
   * - 20:9
     - frame counter
     - increments per interleaver frame, wraps at 4096
   * - 8
     - reserved
     - sent as 0 and ignored
   * - 7:0
     - CRC
     - CRC-8, polynomial 0x07, initial value 0, over h[47:8] MSB first

A header is valid only if all of the following hold:

- every Golay codeword decodes (up to three bit errors each are corrected) and
  the CRC matches;
- no header symbol was received while the path was blocked;
- the modulation is not 3, 2 <= p <= 32, p < n, D <= n, m n <= 2040 and b < D;
- when its frame counter equals that of the open interleaver frame, its n, p,
  m and D equal those of the open frame. A header with a new frame counter opens
  a new frame with its own parameters, whatever its b.

Payload
   P = m n bytes, sent MSB first. The bits are scrambled by an exclusive-or with
   the output of the PRBS x^15 + x^14 + 1, restarted at each payload with the
   state s[14:0] all ones. For each payload bit the scrambler output is
   s[14] xor s[13], and the state then shifts to {s[13:0], output}. The bits are
   grouped into symbols of the header's modulation. The last 8PSK symbol is
   padded with zero bits, which are not scrambled. A payload has
   ceil(8P / bits per symbol) symbols.

Interleaver frames
------------------

An interleaver frame is D bursts that carry C = m D codewords of n bytes. The
transmitter writes the codewords as rows and sends columns. Byte j of the frame,
with j = b P + (byte position in the payload), is byte j div C of codeword
j mod C. The code parameters n, p, m and D may change only between frames.

A lost burst costs every codeword of its frame ceil(n / D) erasures, so a frame
survives one lost burst only when ceil(n / D) <= p.

Reed-Solomon code
-----------------

The code is over GF(256) with primitive polynomial 0x11D, generator alpha = 2
and first consecutive root alpha^0. It is systematic with the p parity bytes
last and is shortened by leading zeros, so k = n - p. Byte 0 of a codeword is
its highest-degree coefficient and is sent first. This is reedsolo's default
(fcr = 0). The galois package must be given c = 0, because its default is 1.

Burst verdicts
--------------

A burst whose header a path accepted is checked for a cycle slip at the
expected end of the next unique word, its verdict point. That is the UW end
given by the burst's header plus the burst's length, searched within +-2
symbols. The point is reached whether or not the path is blocked there,
because blocked symbols still count. The verdict decides whether the burst's
bytes are passed as received or erased whole.

.. list-table:: Verdict at the verdict point
   :header-rows: 1

   * - At the verdict point
     - Verdict
     - Bytes of the burst
   * - UW found with zero rotation
     - verified
     - as received
   * - UW found with a rotation
     - slipped, counted in ``PATH_SLIPS``
     - erased
   * - UW not found, position blocked, quality and walk rules hold
     - unverified, counted in ``PATH_UNVERIFIED``
     - as received
   * - UW not found, position blocked, quality or walk rule fails
     - slipped
     - erased
   * - UW not found, position not blocked
     - deferred
     - decided later

The UW position is blocked when any symbol received while the path was
blocked falls between the first symbol of a UW ending at the early edge of the
window (expected end minus 65) and the late edge (expected end plus 2). A
blocked symbol up to three symbols after the late edge may also count.

The quality rule holds when at least one payload symbol of the burst was
received unblocked, and the last 64 payload symbols received unblocked (all
of them, if fewer) each had a valid short-window Es/N0 estimate at or above
the field of ``VERDICT`` for the modulation the symbol was demapped with,
which for a payload is the modulation its header gave: ``VERDICT[7:0]`` for
BPSK, ``VERDICT[15:8]`` for QPSK and ``VERDICT[23:16]`` for 8PSK. The
estimate is the path's running Es/N0 over about 64 symbols, log2 of the
linear ratio in Q4.4 (16 per doubling, so 0x20 is 6.02 dB), compared
unsigned. It is valid once it has filled since the path's last restart. A
field of 0 therefore requires only a valid estimate. The rule does not see a
slip of 2 pi/M itself, only the fall in Es/N0 that often comes with one. The
reset values were set from the measured shares of clean and slipped bursts
that pass the rule (Frame sync and header, section Verdict threshold).

The walk rule holds when ``VERDICT[31:24]`` is 0, or when the magnitude of
the carrier loop's walk over the payload is below ``VERDICT[31:24]`` times
2 pi/(256 M), with M of the payload's modulation. The walk is the change of
the loop's NCO phase over the payload, less the phase that the loop
integrator held at its start would have advanced over as many loop updates,
taken modulo 2 pi into [-pi, pi). It is counted in the loop's own updates,
from the one that carrier recovery presents in the cycle the first payload
symbol reaches frame sync's payload reader to the last one before the
payload's end token. These are the updates of the symbols about 17 after the
payload's own, the latency from carrier recovery to that reader. The NCO
phase is taken as 16 bits and the integrator modulo 2 pi. A loop that slips
moves its NCO by 2 pi/M against the line, whereas a clean loop keeps to it,
so the rule refuses a slip that the quality rule misses because the Es/N0
came back before the payload's end.

A deferred verdict is given at the next UW found, in lock or after a return
to hunting: verified at zero rotation, slipped otherwise, and a rotation
there slips every deferred burst since the last verdict. A path restart (warm
or cold search, search retry, lock loss, or ``COMMAND`` restart) gives every
pending verdict at once:

- a deferred verdict is slipped;
- a verdict whose verdict point has not been reached follows the quality and
  walk rules (unverified or slipped), because after the restart the UW
  position is no longer known and the carrier has been re-seeded;
- a restart after the verdict point has no effect on that burst, whose
  verdict was already given.

``PATH_SLIPS`` counts rotations found at a UW in lock, so a burst slipped by
the quality or walk rule or at a restart is not counted there.

A burst after a missed UW position, or one whose first Golay codeword fails or
gives modulation 3, has no known modulation. Its payload is demodulated with
M = 8 up to the next UW found, and so is that UW. The carrier lock detector
is held over these symbols. It sums no term and ends no window there, so
``PATH_STATE[5]`` keeps its value over them and the acquisition controller
sees no lock loss from the fallback order. The detector runs again from the
next header on, continuing the window it had open.

Decoded data stream
-------------------

Every codeword of every accepted frame is delivered, in codeword order 0 to
C - 1 and frame by frame, as its k data bytes. A frame whose accepted bursts
were all aborted is delivered with every byte erased. A frame that only
missing-burst tokens opened is not delivered. ``tlast`` marks the last data
byte of each codeword. ``tuser`` is constant over the codeword.

.. list-table:: m_axis_data_tuser
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - corrected
     - bytes of the codeword changed by the decoder
   * - 15:8
     - erasures
     - bytes of the codeword received as erased
   * - 16
     - failed
     - the decoder could not decode the codeword, the data bytes are as
       received
   * - 17
     - frame_first
     - the codeword is codeword 0 of its frame
   * - 23:18
     - reserved
     - zero

When 2 e + f <= p, for e byte errors and f erasures, the data bytes are those
sent and ``failed`` is clear. Otherwise the output is a codeword with
``failed`` clear, or the received bytes with ``failed`` set. It is never a
non-codeword with ``failed`` clear. A byte is erased when any symbol under it
was blocked, had a reliability code below ``DEMAP[7:0]`` or was received while
the path was unconfirmed, or when its
burst was missing, slipped or aborted, or had ended without a verdict when its
frame was closed early by the deinterleaver's backstop or by a later frame. A byte of a missing, slipped or aborted
burst enters the decoder as 0x00, so a failed codeword delivers 0x00 in its
place.

A frame that finds both deinterleaver banks busy is dropped whole and counted
in ``FRAME_OVERFLOWS``, and nothing of it is delivered. When a frame's
backstop runs out in the cycle in which the next frame's first token arrives,
the open frame is closed once and delivered, and the new frame opens in the
other bank.

Report stream
-------------

A report packet of four beats is sent for each burst whose header frame sync
accepted, once it knows the burst's verdict. A burst that frame sync never saw,
or whose header failed, gets no report. A burst aborted by a restart while its
payload is read has no verdict and gets no report. The Es/N0 field is the M2M4 estimate
over the payload symbols of that burst, so its spread is that of the estimator
over the burst length (about 1 dB for a 128-symbol payload). Reports wait in an eight-packet FIFO. A report that finds the FIFO full
is dropped and counted in ``REPORTS_DROPPED``. The codeword counts it carried
stay in the block and are sent with the next accepted report.

.. list-table:: Report packet
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0, 13:8, 16:14, 20:17, 24:21, 26:25, 27, 29:28
     - n, p, m - 1, D - 1, b, modulation, path, packet kind (0)
   * - 1
     - 11:0, 13:12, 31:16
     - frame counter, verdict (0 verified, 1 unverified, 2 slipped), Es/N0 in
       dB times 256 (signed)
   * - 2
     - 31:0
     - total carrier frequency (derotator FCW plus the carrier loop
       integrator), cycles per sample times 2^32, signed. From the second
       burst after both locks it is within 3e-4 Rs of the carrier at Es/N0
       of 10 dB or more, and within 2e-3 Rs down to the lowest Es/N0 of
       each modulation
   * - 3
     - 9:0, 19:10, 29:20
     - codewords decoded without change, corrected, failed, since the
       previous accepted report, each saturating at 1023

In the diversity build the selector adds a selection report for each burst
that leaves it (at its verdict, or as a missing or aborted burst). It has
packet kind 1 and shares the FIFO, the drop rule and REPORTS_DROPPED with the
path reports. It carries no codeword counts, so a dropped selection report
loses nothing that a later report would carry, and the codeword counts are
cleared only when a path report is accepted. The single-path build sends
packet kind 0 only.

One report enters the FIFO (or is dropped) per cycle. Waiting path reports go
ahead of a waiting selection report, and a selection report that arrives while
the previous one still waits replaces it. The replaced one is counted in
``REPORTS_DROPPED``.

.. list-table:: Selection report packet
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 7:0, 13:8, 16:14, 20:17, 24:21, 26:25, 27, 29:28, 31:30
     - n, p, m - 1, D - 1, b, modulation of the selected burst, 0, packet
       kind (1), copy used (0 none, 1 path 0, 2 path 1, 3 mixed)
   * - 1
     - 11:0, 31:16
     - frame counter, 0
   * - 2
     - 10:0, 26:16
     - bytes taken from path 0, bytes taken from path 1
   * - 3
     - 10:0
     - late bytes dropped

Reliability
-----------

Each symbol's reliability is the log-likelihood ratio (LLR) of its decision
against the nearest point across the decision boundary,
``LLR = d sin(pi/M) 2A / sigma^2``, where d is the symbol's distance to the
boundary and A and sigma^2 are the path's signal amplitude and noise variance
per dimension from a running estimate over about 64 symbols. The estimate
follows each path's own signal, fades without a blockage tag included, and
does not depend on the AGC level. It is carried as the 8-bit code
``128 + 8 log2(LLR)``, rounded and saturated to 0 to 255, so 8 codes are one
doubling and code 128 is an LLR of 1. A byte's reliability is the lowest code
of the symbols under it.

- A symbol is erased for low reliability when its code is below
  ``DEMAP[7:0]``. The register is thus a bound on the weighted LLR,
  2^((T - 128)/8), the same in the single-path and the diversity build and for
  every modulation. Blocked and unconfirmed symbols are erased whatever their
  code.
- In the diversity build the selector compares the codes of the two copies as
  they are, which compares their LLRs.
- After a restart of a path (a new search or a carrier reseed), until 64
  symbols that are not blocked have been received, the path's weight is that
  of a signal at Es/N0 of 10 dB with symbols at magnitude 8192. Blocked
  symbols leave the estimate unchanged.

The estimate, its fixed-point steps and the cycle rules for verification are
specified in the demapper section of the carrier recovery and demapper notes.

Diversity selection
-------------------

In the diversity build both paths demodulate the same carrier, and the
selector combines their bursts byte by byte before the one deinterleaver. The
data stream, its codeword status and the path reports follow the rules above
for the combined bursts. A burst is identified by its frame counter and burst
index (its key). The selector keeps the key of the last burst it passed on and
handles the copies of each later burst as follows.

- Two copies with the same key and the same header are matched. Each payload
  byte is taken from the unerased copy, or from the copy with the larger
  reliability code (see Reliability) when both are unerased or both erased,
  from path 0 on a tie. The byte keeps the erasure flag and reliability of its
  copy.
- A copy that ends early (its path restarted) leaves the rest of the burst to
  the other copy. A burst is aborted only when no copy has the next byte, and
  then it is erased whole.
- The burst's verdict comes from the copies that supplied at least one byte
  and ended with all their bytes. It is slipped, and the burst erased whole,
  when any of them found a rotation at the next UW. Otherwise it is verified
  when any of them is verified. Otherwise it is slipped when any of them is
  slipped without a UW that showed it (by the quality or walk rule, or a deferred
  verdict at a restart), and unverified when all of them are unverified. So a
  verified copy beats an unverified one and one slipped by the quality
  rule. A copy that supplied no byte does
  not vote, so its slip erases nothing. The bytes are chosen before the
  verdicts are known, so an unverified copy's bytes that won the choice pass
  as received even when the other copy is verified.
- Once the verdict of one copy of a burst is in and 104 symbols (the pulses
  the deinterleaver's backstop counts, from the cycle after the burst's end
  left the selector) have passed, a verdict of the other copy that has not arrived is
  given up, as when its path missed the unique word after the burst
  unblocked and deferred the verdict, and is dropped when it comes. The burst then takes the verdict of
  the copy that is in, whether or not that copy supplied bytes.
  With one path delivering, every verdict thus leaves within 104 symbols of
  its burst's end, and the frame has all its verdicts before the
  deinterleaver's backstop. While no copy's verdict is in (both paths
  deferred it, or one copy alone did), the selector waits as one path
  would, and a first verdict after the 104 symbols starts the count again.
  A verdict given up under the buffer limit below leaves the burst slipped
  when no copy's verdict is in.
- A burst is missing only when it is missing on both paths, or missing on one
  and absent on the other. A missing copy against a received one passes the
  received one.
- A path that has delivered no copy of a burst when the other path has
  delivered ``DIVERSITY.timeout`` payload bytes after its own copy started, or
  a missing token after it, is absent for that burst, and the burst is passed
  on from the other path alone. A copy that arrives later is late: it and its
  bytes are dropped, and each late byte is counted in ``SEL_LATE_BYTES``. A
  timeout of 0 never waits. A copy that starts no later than the other copy's
  timeout-th byte and its next missing token is always matched.
- A copy whose key is 1 to 15 frame counters behind the last key passed on,
  or equal to it in frame counter with a burst index not above it, is late.
  This is the deinterleaver's rule for a closed frame.
- When copies of one key are in a different order on the two paths, the
  earlier key by a half-range compare of the 16-bit key {frame counter, burst
  index} is passed first and the other path is absent for it.
- Two copies with the same key and different headers (n, p, m, D or
  modulation) are both dropped, the burst is passed on as missing with path
  0's header, and ``SEL_HEADER_MISMATCHES`` counts it. Their bytes are not late
  bytes.
- Each path has a skew buffer of 192 bytes and 16 burst tokens. When a path's
  buffer holds 176 bytes or 12 tokens, the selector stops waiting for the other
  path: a burst waiting for the other copy's start is passed on with the other
  path absent, a copy that has not delivered the next byte is cut (its remaining
  bytes are late bytes), and a verdict not yet received is given up as above. A start
  that finds fewer than three free token entries drops its whole burst, and a
  missing token that finds none is dropped. A byte that finds the byte buffer
  full is dropped with the rest of its burst's bytes, and the burst's end
  becomes an abort. Each of these counts once in ``SEL_OVERFLOWS``. The
  selector stops waiting only where it waits for the other path, so a path
  can still fill its buffer while the selector sends the other path's copy
  at that path's pace or flushes copies of both paths, and then loses tokens
  at the input. ``DIVERSITY.timeout`` values above 160 act as 160, so a copy
  matched within the timeout is never cut for its skew alone.
- ``SEL_ABSENT`` counts the bursts passed on with one path absent.

Nothing is ever stalled towards a path, and the single-path build has no
selector. The deinterleaver's backstop counts path 0's symbols, and path 1's
instead once path 0 has given none for 1,024 clock cycles, until path 0's
next symbol. So a frame is still closed by its backstop when path 0's samples
stop, at most 1,024 cycles of symbols late. A selection
report is queued for each burst that leaves the selector. Copy used is 1 or 2
when every byte came from that path, 3 when bytes came from both, and 0 when
no byte was passed (missing, header mismatch, or aborted before its first
byte). Its late bytes are those dropped since the previous selection report,
so a late copy is reported with a later burst.

Registers
---------

The register space is 4 KiB with 32-bit registers on word addresses. A read or
write of an address not listed below, or of an address that is not
word-aligned, answers SLVERR, and so does a write to a read-only register. A read that answers SLVERR returns zero, and a
write that answers SLVERR changes nothing. Byte strobes apply to every
read-write register. Bits not listed read as zero and ignore writes.

.. list-table:: Control and configuration
   :header-rows: 1
   :widths: 8 22 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x42474C01
     - identification
   * - 0x004
     - BUILD
     - RO
     - 0x00000021 (single-path), 0x00000022 (diversity)
     - [3:0] NUM_PATHS, [7:4] largest number of paths of any build
   * - 0x008
     - CTRL
     - RW
     - 0x00002201
     - [0] enable, [7:4] carrier select (offset store entry),
       [9:8] roll-off (0: 0.05, 1: 0.10,
       2: 0.20, 3: 0.35), [13:12] log2 of M_acq (1, 2 or 3)
   * - 0x00C
     - COMMAND
     - WO
     - 0
     - [0] restart acquisition, [1] clear statistics. Writing 1 starts the
       action, reads return 0. [1] leaves the codeword counts that wait for
       the next report.
   * - 0x010
     - BLOCK_THRESHOLD
     - RW
     - 0x80002000
     - [15:0] entry threshold, [31:16] exit threshold, each a ratio of the
       64-sample window energy to the tracked reference, Q0.16. Entry needs
       two windows, one ending 64 samples after the other, both below the
       entry ratio, and the blocked tag covers both.
   * - 0x014
     - AGC
     - RW
     - 0x0AE22000
     - [15:0] AGC RMS target, [19:16] AGC loop shift, [23:20] DC loop shift,
       [27:24] reference tracking shift. After reset the DC loop starts at
       shift 2 and moves up one after 2^g unblocked samples at shift g, so
       it never runs above the register's shift and reaches it after
       2^shift - 4 samples. While the carrier is locked, at any carrier
       frequency, each decided symbol also steps the DC estimate back by
       its own share of the input mean, so a carrier at DC or on a line of
       the burst rate leaves no bias. The first of these steps after reset
       takes a gear above 10 back to 10, and no later step changes the gear
       (see the front-end notes, DC removal). A shift of 0 holds the
       estimate.
   * - 0x018
     - SEARCH
     - RW
     - 0x02000010
     - [5:0] 64-symbol frames per search (0 counts as 1, a warm search
       with M = 4 takes at least 2 and one with M = 8 at least 8; a warm
       search that alternates M = 4 and M = 8 takes this many of each, at
       least 4 with M = 4 and 8 with M = 8), [31:16] peak threshold over the
       spectrum mean, Q8.8
   * - 0x01C
     - SEARCH_WINDOW
     - RW
     - 0x00800000
     - warm search window, +- this many FCW units (a warm search that
       alternates M = 4 and M = 8 searches at most +-41 x 2^21 with M = 8 and
       +-20 x 2^22 with M = 4)
   * - 0x020
     - TIMING
     - RW
     - 0x00000002
     - [1:0] timing block L = 64 x 2^value symbols, [4] squared (0: the
       timing line comes from the envelope that the roll-off selects, 1: from
       the squared envelope at every roll-off). L must be 512 at roll-off
       0.05 and at least 128 at 0.10 with [4] set.
   * - 0x024
     - TIMING_ACQ_GAIN
     - RW
     - 0x00000103
     - [8:0] proportional gain, [24:16] integral gain, each as mantissa
       [8:5] and right shift [4:0]
   * - 0x028
     - TIMING_TRACK_GAIN
     - RW
     - 0x010B0106
     - as TIMING_ACQ_GAIN, tracking gear
   * - 0x02C
     - CARRIER_ACQ_GAIN
     - RW
     - 0x018D01C8
     - as TIMING_ACQ_GAIN, carrier loop acquisition gear
   * - 0x030
     - CARRIER_TRACK_GAIN
     - RW
     - 0x019101CA
     - as TIMING_ACQ_GAIN, carrier loop tracking gear
   * - 0x034
     - CARRIER_LOCK
     - RW
     - 0x20008104
     - [4:0] log2 of the seed block in symbols (at most 5), [11:8] windows
       above the threshold to enter lock, [15:12] windows below the threshold
       to leave lock (0 acts as 1 in both), [31:16] lock detector threshold.
       The detector holds while the modulation is unknown (see Burst
       verdicts). The threshold also decides the steady lock of the line
       timer (see Line timer)
   * - 0x038
     - DEMAP
     - RW
     - 0x00000000
     - [7:0] reliability code below which a symbol is erased (see
       Reliability), 0 erases none
   * - 0x03C
     - FRAME
     - RW
     - 0x00040028
     - [15:0] UW correlation threshold as the correlation magnitude in
       symbols (64 for a clean UW), [19:16] UW misses in lock before hunting
   * - 0x040
     - BASE_FCW
     - RW
     - 0x00000000
     - centre of the cold search, cycles per sample times 2^32
   * - 0x044
     - GAP
     - RW
     - 0x00000064
     - [15:0] a gap that began while the path was tracking or settling and
       ends at most this many ticks after the last tracking lock (see Gap
       limits) resumes with the FCW, the carrier loop and the gears it had,
       with no search
   * - 0x048
     - STORE_ERROR
     - RW
     - 0x95C39600
     - error of an offset store prediction: [15:0] frequency error fe in
       FCW units, [31:16] drift error de in FCW units per tick times 2^16.
       They set the error bound and the stale age (see the offset store window)
   * - 0x04C
     - RETRY
     - RW
     - 0x00004E20
     - [15:0] ticks in settling or tracking without frame lock, counted from
       the last search result, the other-line retry or the fall of frame lock,
       before the path leaves its line as at the line timer (see Line timer),
       0 disables. It ends every line, a held or re-seeded one too. At the
       reset value (20 ms) it ends no hold that starts at the line's first
       verdict, at every symbol rate from 1 Msym/s (see Line timer). A
       re-seeded line is also left W after a re-seed that missed, at any
       value here, 0 included (see Line timer)
   * - 0x050
     - TRIAL_DELAY
     - RW
     - 0x002DC6C0
     - [23:0] ticks of blockage after which acquisition trials run regardless
       of the blocked tag, 0 disables the trials
   * - 0x054
     - TRIAL_PERIOD
     - RW
     - 0x00002710
     - [15:0] ticks given to each acquisition trial
   * - 0x058
     - STORE
     - RW
     - 0x0000071A
     - offset store tracker: [3:0] update interval U (one update every 2^U
       ticks), [7:4] alpha shift, [11:8] beta shift
   * - 0x05C
     - DIVERSITY
     - RW
     - 0x00000080
     - [8:0] selector timeout in bytes. Diversity build only, SLVERR in the
       single-path build.
   * - 0x060
     - TICK_COUNT
     - RO
     - 0
     - ticks of ``time_tick_i`` since reset, wrapping at 2^32
   * - 0x064
     - TIMING_RATE
     - RW
     - 0x00000240
     - cold-start timing rate: [7:0] clamp in ppm of the symbol rate,
       [9:8] span N = 512 x 2^value symbols, the slope is the mean of the
       full-window estimates over the second N symbols less the mean over
       the first N, divided by N
   * - 0x068
     - PHASE_GAP
     - RW
     - 0x00000014
     - [23:0] a return at most this many ticks after the last tracking lock
       (see Gap limits) keeps the held timing phase, as a resume or as a
       prior of a warm start; a later one restarts the timing window with no
       prior
   * - 0x06C
     - VERDICT
     - RW
     - 0x40412414
     - lowest short-window Es/N0 of an unverified burst, log2 in Q4.4, per
       modulation: [7:0] BPSK, [15:8] QPSK, [23:16] 8PSK; [31:24] largest
       loop walk of an unverified burst in 256ths of 2 pi/M, 0 for no walk
       check (see Burst verdicts). The Es/N0 fields are sampled per symbol,
       so a write applies from the next symbol of each path. The walk field
       is sampled at the end of each payload.

.. list-table:: Interrupts
   :header-rows: 1
   :widths: 8 22 8 14 48

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x080
     - IRQ_STATUS
     - R/W1C
     - 0
     - reads IRQ_RAW AND IRQ_ENABLE. Writing 1 to a bit clears it in
       IRQ_RAW.
   * - 0x084
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per source. Bits of a path that the build does not have
       read as zero and ignore writes.
   * - 0x088
     - IRQ_RAW
     - RO
     - 0
     - latched sources, whatever their enable

.. list-table:: Interrupt sources
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - a frame was dropped because both deinterleaver banks were busy
   * - 1
     - a report was dropped
   * - 2
     - a codeword failed
   * - 3
     - a burst of an already closed frame was dropped
   * - 4 + 4p
     - path p gained frame lock
   * - 5 + 4p
     - path p lost frame lock
   * - 6 + 4p
     - path p entered blockage
   * - 7 + 4p
     - path p found a cycle slip

.. list-table:: Path status, one block at 0x100 + 0x40 p
   :header-rows: 1
   :widths: 10 22 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - PATH_STATE
     - RO
     - [2:0] acquisition state (0 idle, 1 cold search, 2 warm search,
       3 settling, 4 tracking, 5 blocked), [4] timing lock, [5] carrier lock,
       [6] frame lock, [7] blocked, [10:8] last UW rotation in pi/4 steps,
       [15] deinterleaver busy. [4] and [5] keep their values through a
       blockage and fall within 2 cycles after a warm or cold search starts.
       From reset to its first sample a path reads idle with [7] set
       (0x0080).
   * - 0x04
     - PATH_FCW
     - RO
     - derotator FCW, signed
   * - 0x08
     - PATH_INTEGRATOR
     - RO
     - carrier loop integrator in FCW units, signed
   * - 0x0C
     - PATH_SATURATIONS
     - RO
     - requantization saturation events, saturating count
   * - 0x10, 0x14
     - PATH_SAT_MASK, PATH_SAT_MASK_HIGH
     - RO
     - sticky mask of the points that saturated, 40 bits, four per unit from
       bit 0: ingest, derotator, matched filter, frequency search, timing,
       interpolator, carrier recovery, demapper, frame sync, offset store
   * - 0x18
     - PATH_UNVERIFIED
     - RO
     - unverified verdicts given by the path (see Burst verdicts), a counter
       like the PATH counters below
   * - 0x1C
     - PATH_TIMING_RATE
     - RO
     - tracked timing rate in samples per symbol slot times 2^26, signed,
       20 bits sign-extended (268.4 per ppm of the symbol rate)
   * - 0x20 to 0x3C
     - PATH counters
     - RO
     - bursts (accepted headers, aborted ones included), UW misses, header
       failures, slips, blockages, cold acquisitions, warm acquisitions, warm
       search failures

Saturation sites
~~~~~~~~~~~~~~~~

Every requantization of a path rounds half to even and saturates. A unit
raises one flag bit per output sample or symbol in which any site of that bit
saturated. PATH_SATURATIONS adds the number of flag bits set in each cycle, and
the mask bit stays set until the statistics are cleared. Unit u owns mask bits
4u to 4u + 3 with u in the order of the path status table above. A bit not
listed below is never set. Frame sync arithmetic is exact, and the acquisition
controller has no mask bits.

The last column says whether a signal at the sample input can saturate the
site. It was judged by reasoning on the fixed-point formats, not measured.
Sites marked "no" can be driven to saturation only from inside the unit, so
their unit benches force them.

.. list-table:: PATH_SAT_MASK bits
   :header-rows: 1
   :widths: 6 14 44 36

   * - Bit
     - Unit
     - Sites
     - Reached from the sample input
   * - 0
     - ingest
     - DC-free sample (Q12.3), DC estimate update, decision step of the
       DC loop
     - no for the first two. Any 12-bit input minus a DC estimate inside the
       input range fits Q12.3, and a sample step moves the estimate only
       between its value and the sample. A decision step is 4 A 2^-shift,
       with A the input RMS as the AGC gain gives it, so it reaches the
       2,048-LSB range of the estimate only at a DC loop shift of 1 or 2
       with an input near full scale.
   * - 1
     - ingest
     - energy sample (sample minus DC estimate, 12 bits), reference step,
       reference sum
     - yes for the energy sample, when the input swings to one rail while the
       DC estimate sits near the other (a large DC offset). The reference
       step and sum cannot saturate.
   * - 2
     - ingest
     - AGC output, both rails
     - yes, when the input level rises faster than the AGC loop follows (a
       strong return after a weak signal or silence).
   * - 3
     - ingest
     - gain rounding, AGC power error, AGC step, gain clamp at 2^-4 or 2^12
     - yes for the error on a single output sample above about 2.24 times
       the target at the reset target (1.41 to 2.24 times, by target), which
       the peaks of a nominal signal reach; yes for the step and clamp on a
       large overload or a silent input that drives the gain to its limit.
       The gain rounding cannot saturate.
   * - 4, 5
     - derotator
     - mixer output, real and imaginary
     - yes, when the AGC output sits near full scale on both rails, because a
       rotation of such a sample leaves the 16-bit range.
   * - 6
     - derotator
     - sine and cosine rounding
     - no. The table peaks at 32767.
   * - 8, 9
     - matched filter
     - output rounding, real and imaginary rail
     - yes, on overshoot of a signal above an RMS of about 12,450 at the
       filter input, which only an overload ahead of the AGC produces.
   * - 12
     - frequency search
     - power-of-two normalizer, both rails
     - yes, when a sample lies more than about 8 times above the mean level
       of the block that set the gain, for example a level step during a
       search.
   * - 13
     - frequency search
     - the three squaring stages and the rail limit after the M-th power
     - no. Each stage scales its input so that it never saturates, and the
       limiter clips to +-1023 before the 16-bit requantization.
   * - 14
     - frequency search
     - FFT rescaling after each stage pair, twiddle products
     - no. Limited inputs of at most 1023 per rail keep every stage of the
       DFT over 16 below 2^15.
   * - 15
     - frequency search
     - bin power
     - no. The power is at most 2^31 before its shift of 8.
   * - 16
     - timing
     - squared envelope ``|x|^2 / 2^14`` (roll-off 0.35, every roll-off with
       TIMING.squared)
     - no. A 16-bit sample gives at most 2^17. The magnitude that roll-off
       0.05 to 0.20 take is exact and has no site.
   * - 17
     - timing
     - ppm clamp conversion
     - no. 255 ppm is 68,452 in Q6.26.
   * - 18
     - timing
     - tracker error (+-8 samples), phase and rate steps, cold slope
     - no. The error is formed from a phase unwrapped against the tracker's
       own phase, the gains are below 1, and the slope of at most 64
       samples over 512 symbols fits.
   * - 19
     - timing
     - tracker rate (20 bits, +-1,953 ppm), timing phase output
     - no. The rate stays near the clock offset, and the phase is taken
       modulo four samples.
   * - 20
     - interpolator
     - Farrow internal terms (scaled sum, O3, products, Q, R)
     - no. O3 saturates only for full-scale taps of alternating sign, which
       the matched filter does not pass.
   * - 21
     - interpolator
     - Farrow output
     - yes, on overshoot of a matched-filter output near full scale.
   * - 24
     - carrier recovery
     - CORDIC magnitude
     - no. The magnitude of a 16-bit symbol is at most 46,341 and fits.
   * - 25
     - carrier recovery
     - proportional and integral products
     - no. A 16-bit phase error times a 4-bit mantissa stays below 2^30.
   * - 26
     - carrier recovery
     - NCO phase rounding, loop integrator (+-2^30)
     - no for a signal within the search range. The integrator could only
       reach its limit if the loop ran away, which the acquisition
       controller ends by a new search.
   * - 27
     - carrier recovery
     - seed terms (magnitude times cosine and sine), seed block average
     - no. Each term is at most the symbol magnitude, and so is the average.
   * - 28
     - demapper
     - symbol reliability code (8 bits), counted for symbols not blocked
     - yes, for a symbol of zero magnitude that is not blocked. An LLR
       above 2^15.9 or below 2^-16 otherwise needs an Es/N0 above about
       40 dB.
   * - 29
     - demapper
     - symbol power ``r^2 / 2^15`` for the M2M4 sums
     - yes, only for a symbol of magnitude above 46,340, that is with both
       rails clipped.
   * - 30
     - demapper
     - Es/N0 mantissa, scaled fourth moment, square root, dB output
     - not established for the dB output. The scaled fourth moment takes its
       right-shift requantizer only for a negative alignment shift, which no
       input produces because N S4 is at least S2 squared, so that site is
       checked only by forcing it in its unit test.
   * - 31
     - demapper
     - short-window Es/N0 code (quality), counted for filled estimates and
       symbols not blocked; the projections, decision-error energy and leaks
       of the running estimate share the bit and cannot saturate
     - yes, for an Es/N0 estimate below 0 dB (noise alone, or a carrier
       loop that has not locked) or above 48 dB.
   * - 36
     - offset store
     - drift of an alpha-beta step, at the clamp of its term or at the
       32-bit sum (see Offset store learning)
     - no at the STORE reset value, where a step moves the drift by half the
       residual in units of 2^-16 FCW per tick and no residual within the
       search range comes near the limit. Yes with small U and beta shift
       when a trusted interval measures a frequency jump.

.. list-table:: Decoder counters
   :header-rows: 1
   :widths: 10 22 8 60

   * - Address
     - Name
     - Access
     - Counts
   * - 0x200
     - CW_OK
     - RO
     - codewords decoded without change
   * - 0x204
     - CW_CORRECTED
     - RO
     - codewords corrected
   * - 0x208
     - CW_FAILED
     - RO
     - codewords that failed
   * - 0x20C
     - ERASURES
     - RO
     - erased bytes in decoded codewords
   * - 0x210
     - FRAME_OVERFLOWS
     - RO
     - frames dropped whole
   * - 0x214
     - BURSTS_DROPPED
     - RO
     - bursts of an already closed frame
   * - 0x218
     - REPORTS_DROPPED
     - RO
     - reports dropped on a full FIFO
   * - 0x21C
     - SEL_LATE_BYTES
     - RO
     - late bytes dropped by the selector
   * - 0x220
     - SEL_HEADER_MISMATCHES
     - RO
     - bursts whose two copies have different headers
   * - 0x224
     - SEL_OVERFLOWS
     - RO
     - skew buffer overflow events
   * - 0x228
     - SEL_ABSENT
     - RO
     - bursts passed on with one path absent

The selector counters (0x21C to 0x228) exist in the diversity build only and
answer SLVERR in the single-path build.

.. list-table:: Offset store window, entry e of path p at 0x400 + 0x100 p + 0x10 e
   :header-rows: 1
   :widths: 10 14 8 68

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x0
     - STORE_FCW
     - RW
     - stored frequency, cycles per sample times 2^32, signed
   * - 0x4
     - STORE_DRIFT
     - RW
     - drift in FCW units per tick times 2^16, signed
   * - 0x8
     - STORE_STAMP
     - RO
     - tick count of the last write of the entry
   * - 0xC
     - STORE_INFO
     - RW
     - [0] valid, [3:1] order set, the modulations that the carrier's
       accepted headers carried ([1] BPSK, [2] QPSK, [3] 8PSK), [8] stale
       (read-only), [31:12] timing rate of the carrier, as
       PATH_TIMING_RATE (read-only)

Every word of the window resets to 0. A write to STORE_FCW or STORE_DRIFT
changes the strobed bytes, sets STORE_STAMP to the value TICK_COUNT holds in
the cycle before ``bvalid`` rises and clears stale. A write to STORE_INFO with byte 0 strobed sets valid and the
order set from bits 3:1, and writing valid as 0 invalidates the entry. The
timing rate of an entry is written by the path only, with each learning write
below. An entry that software wrote and the path never learned keeps rate 0.
The window of a path that the build does not have answers SLVERR.

The age of an entry is TICK_COUNT minus its stamp, modulo 2^32. Its error
bound at age a is fe + floor(de * a / 2^16), with fe and de from STORE_ERROR.
The stale age is the smallest age at which the bound reaches
floor(SEARCH_WINDOW / 2), and 2^32 - 1 when no smaller age does (with de = 0,
for example). It is 0 when fe alone reaches half the window. An entry is
stale once its age has reached the stale age, and it stays stale until it is
written again, so an entry whose age wraps never looks fresh. A write of
SEARCH_WINDOW or STORE_ERROR that changes the stale age applies to it at most
101 cycles later, and the stale age before the write holds until then.

Offset store learning
~~~~~~~~~~~~~~~~~~~~~

Each path learns the frequency, drift and timing rate of the carrier it
receives into the entry given by CTRL carrier select, and uses the entry at
the next return. We call the entry latched by the path "the entry". It is
the value of CTRL carrier select at the last cold search start or prediction
(below).

The path learns only while it trusts its lock:

- Trust opens when the path accepts a UW (the first after hunting, or one at
  its expected position with zero rotation) followed by a valid header while
  PATH_STATE shows warm search, settling or tracking and CTRL carrier select
  equals the entry.
- Trust is withdrawn until the next such UW when the acquisition state
  leaves tracking for anything but a blockage, when a search starts or the
  other M = 8 line is tried, when a warm line found with another M re-seeds
  the carrier, when either lock bit (PATH_STATE[4] or [5]) falls, when a
  blockage ends without resuming, on ``COMMAND[0]``, on disable, and when
  CTRL carrier select differs from the entry.
- A gap that resumes (see GAP) keeps trust, because both loops were held
  through it and the integrator is unchanged. Learning stops while the path
  is blocked, so the next write after the resume is a re-anchor. A resume
  that restarts the timing window (see Gap limits) loses trust with its
  timing lock.
- The path learns while trust is open, the state is tracking and both lock
  bits are set.

Every 2^U ticks of unbroken learning, counted from its start, the entry is
written. The first write after learning starts re-anchors the entry: STORE_FCW
takes the measured total frequency, STORE_DRIFT is kept (set to 0 if the
entry was invalid) and valid is set. Every later write is an alpha-beta step
with the STORE fields, f_p = fcw + (drift * 2^U) >>> 16, r = f_m - f_p,
fcw = f_p + (r >>> alpha) and drift = drift + ((r << 16) >>> (beta + U))
saturated to 32 bits, with arithmetic shifts. The first two steps after a
re-anchor write the frequency only and keep STORE_DRIFT, so they never
saturate. The measured total frequency
f_m is the derotator FCW plus the carrier loop integrator in the cycle of the
tick that ends the interval (an FCW step that has not reached the loop yet is
not counted). Both kinds of write take PATH_TIMING_RATE of that cycle into
STORE_INFO[31:12], set STORE_STAMP to the count of that tick (the value
TICK_COUNT holds from the cycle after it), clear stale and add the
modulation of the last accepted header to the order set. The write lands
five cycles after the tick, and ticks that come in between change neither
the stamp nor the values written. An accepted header also adds its
modulation to the order set at once, valid entry or not, and writes nothing
else. A reserved modulation code counts as 8PSK. Orders leave the set only
with a write of STORE_INFO, and a re-anchor keeps the set. A register write of
the entry while the path learns, or a write that drops an update (see Requests
that meet), makes the next write a re-anchor. A step whose drift saturates is
counted in PATH_SATURATIONS and sets PATH_SAT_MASK bit 36.

The tick that ends an interval belongs to it, so learning must still hold in
the cycle of that tick. A lock that falls in that cycle, or any other
withdrawal there, means that the interval was not held whole. Nothing is
written for it, and the next write is a re-anchor. A withdrawal in any later cycle
leaves the write to land, because f_m was taken while both locks held.
PATH_STATE shows each lock one cycle after the cycle it describes. As seen in
the registers, a lock bit (PATH_STATE[4] or [5]) that first reads 0 in the
first cycle in which TICK_COUNT holds the count of the tick drops the write,
and one that first reads 0 in any later cycle does not.

Only one write is in flight. An interval that ends fewer than six cycles after
the tick of the write before it (possible only when 2^U ticks span fewer than
six cycles) is not written, and the next write is a re-anchor.

The reset values of STORE and STORE_ERROR are derived in the acquisition notes
(Offset store) from the carrier loop's noise, the longest gap of 2 s and the
warm search window. At the reset values the stale age is 7,104,028 ticks.

At a return from a gap that does not resume, the path predicts the entry's
frequency as fcw + ((drift * age) >>> 16) and its error bound, with the age
saturated at the stale age. A valid entry that is not stale starts a warm
search of +-SEARCH_WINDOW around the prediction, and the entry's timing rate
is loaded into the timing tracker (PATH_TIMING_RATE). The carrier loop is
re-seeded in the warm form of its seed, which sets the loop phase only.
PATH_INTEGRATOR starts from zero, and the seed moves it by at most the
prediction's error bound (Cold and warm seed in the carrier recovery and
demapper notes). After reset and after every re-seed, warm or cold, frame
sync takes no UW until the seed has set the loop phase, so a UW that ends
before the seed's phase jump is not taken and its burst is not reported
(Seed in the carrier recovery and demapper notes). An invalid or stale entry starts a cold search.
While the warm search runs, PATH_FCW holds the prediction, and PATH_STATE[5] (carrier
lock) is held low whenever PATH_INTEGRATOR lies outside +-SEARCH_WINDOW, the
window being taken as at most 2^27 (Rs/8). The hold follows the integrator
within a few cycles. The search
cannot find a line out there, and a warm search that finds no line starts a
cold search. So does a warm line after which the path shows settling, without
both locks and without frame lock (PATH_STATE[6]), for 1,024 input samples
(256 symbols), counted as they reach the path. Both cases count a warm search
failure, and the second has already counted a warm acquisition with its
line.

The warm search and the carrier loop until the first header take their M
from the set of modulations that the entry's trusted headers carried:

- With 8PSK in the set the warm search runs M = 4 and M = 8 on alternate
  frames and takes the line of either, and the loop hunts with M = 8.
  Otherwise both take the highest modulation of the set, and an entry with no
  modulation takes M_acq.
- A found warm line moves PATH_FCW by the search offset. When it was found
  with the hunting M, PATH_INTEGRATOR moves by the opposite step, so that
  their sum is kept. When it was found with another M (M = 4 after hunting
  with 8) and frame sync has not locked (PATH_STATE[6] low), the carrier is
  re-seeded at the found M instead: PATH_INTEGRATOR restarts from 0,
  PATH_STATE[5] falls and the path is unconfirmed until the next UW at zero
  rotation.
- A cold line, also the one after a failed warm search, re-seeds the carrier
  with PATH_INTEGRATOR restarting from 0, and no step follows it.
- After a return whose entry's set holds 8PSK, successive cold searches take
  M_acq and M = 8 in turn. The turn begins with M = 8 when the last accepted
  header that the path added to an order set (Offset store learning) carried
  8PSK or the reserved code and was added to the entry of the return. It
  begins with M_acq otherwise, and when no header was added since the last
  restart by ``COMMAND[0]`` or CTRL.enable. The alternation holds until the
  next return or carrier change, which sets it again from its own entry, or
  until such a restart.

A write of CTRL carrier select that changes the entry while the path is in
cold search, warm search, settling or tracking restarts the path at once. The
path holds both loops and shows blocked in PATH_STATE[2:0] for about 40
cycles without a blockage count or interrupt, latches the new entry and
continues as at a return from a gap. A change while blocked applies at the
return.

The path block of a path that the build does not have answers SLVERR. Every
counter is 32 bits wide, saturates at its maximum and is cleared by
``COMMAND[1]``.

Gap limits
~~~~~~~~~~

GAP and PHASE_GAP are compared with the age, the number of ticks since the
last tracking lock, and not with the length of the latest blockage. The last
tracking lock is the last cycle in which the path was not blocked, showed
warm search, settling or tracking, and had both loops locked in their
tracking gears (each loop takes its tracking gear one cycle after its lock
bit rises in warm search and settling). A carrier change sets the age to
zero. The age starts at its maximum after reset, so a path that has not yet
held both locks has no short gap.

- A return with an age of at most GAP from tracking or settling resumes.
  With an age of at most PHASE_GAP too, it keeps the held timing phase and
  PATH_STATE shows the state it had.
- A resume with an age past PHASE_GAP restarts the timing window with no
  prior. PATH_STATE shows settling, the timing lock bit falls, the carrier
  keeps its loop and gear, and the path shows tracking again when both locks
  are back.
- Any other return takes the prediction. Its warm search weights the held
  timing phase only with an age of at most PHASE_GAP, so a short blockage
  before the relock of a long gap gets no prior.

Line timer
~~~~~~~~~~

A path leaves a line that brings no frame lock after a time that depends on
its loops and on the line check below. The count is in input samples as they
reach the path, four per symbol, so it does not depend on the symbol rate. It
runs while PATH_STATE shows settling or tracking and the path is not blocked,
and it is held at zero while frame lock and the carrier lock bit
(PATH_STATE[6] and [5]) are both set. It starts again:

- at every search result, at the other-line retry and at every re-seed on
  the line (below);
- when frame lock and the carrier lock bit stop being set together;
- when the carrier lock bit is set again on a line that is re-seeded when it
  has none (below);
- when the line becomes held and when it stops being held (below);
- at the first verdict of the line check, if both lock bits are set then;
- at a resume past PHASE_GAP (Gap limits), if both lock bits are set then.
  The timing restart clears the timing lock bit, and the line gets W from
  the return to lock again.

The line check measures the line in blocks of 4,096 input samples, counted
while PATH_STATE shows settling or tracking and the path is not blocked. The
first 128 samples in settling or tracking after the line was taken are
skipped, so without a blockage the first verdict comes 4,224 samples (about
1,056 symbols) and at most 56 cycles after the line was taken, and one more
follows every 4,096 counted samples. A verdict is off the carrier when the centre of the matched-filter
output's spectrum lies more than Rs/(2M) from the carrier loop's frequency
(PATH_FCW plus PATH_INTEGRATOR), M being the order that the loop hunts with.
This is halfway to the nearest alias line of the M-th power, Rs/M from the
carrier. A search start, a search result and the other-line retry drop the
verdicts of the line. A cold search gives no verdict and is read instead
(below).

The carrier lock is steady when at least 6 of the lock detector's last 8
windows were above the CARRIER_LOCK threshold. It has no register field. A
line qualifies when both lock bits (PATH_STATE[4] and [5]) are set and the
carrier lock is steady. It stays qualified until either lock bit falls or the
line changes, steady or not. A qualified line that has had a verdict on the
carrier is held. The rule is:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Line
     - Left on the timer
   * - both lock bits set, no verdict yet
     - never
   * - held
     - after 67,072 samples (16,768 symbols)
   * - both lock bits set, a verdict on the carrier, not qualified
     - after W, counted from the first verdict if both lock bits were set at
       it
   * - frame lock seen and a total frequency recorded on the line, carrier
       lock bit clear
     - W after a re-seed that missed. Until then it is re-seeded on the line
       every W with no spacing floor (below)
   * - any other line
     - after W

The hold is the longest UW spacing of the framing (UW, header and a payload
of 2,040 bytes of BPSK, 16,480 symbols), then the next UW and header, and
128 symbols. Its count starts when the line becomes held, which is at the
first verdict on the carrier or later when the lock becomes steady, and starts
again when frame lock falls. A held line that loses a lock bit is no longer
held. Its count starts again, so it gets W from that moment, and with both
lock bits and a steady lock back it is held again on the verdicts it had. A
held line whose lock is no longer steady stays held while both lock bits stay
set.

The line check leaves a line at once, whatever the count:

- on its first verdict, if that is off the carrier;
- on two verdicts in a row off the carrier, once the line has had a verdict
  on the carrier. A single verdict off the carrier changes nothing for such a
  line, held or not.

Such an exit waits while the carrier lock bit is clear, frame lock is set or
a header is being read. No line is left by the timer while frame sync has
found a UW and has not yet decided its header.

W is 2,048 x 2^k samples (512 x 2^k symbols), where k counts the exits to a
cold search on the timer or on the line check since the last frame lock in
warm search, settling or tracking, ``COMMAND[0]`` or enable, at most 6. W is
never less than the longest spacing between two valid headers within one
frame lock since the last ``COMMAND[0]`` or enable, plus 512 samples.

A line on which frame lock has been seen since it was taken is re-seeded on
the line instead of left when it has no carrier lock. In every cycle of a
tracking lock (see Gap limits) with a steady carrier lock the path records
the total frequency, the derotator FCW plus the carrier loop integrator (an
FCW step that has not reached the loop yet is not counted). A search start,
a search result and the other-line retry drop the record. Such a line with a record
and with the carrier lock bit clear takes W with no spacing floor, which is
2,048 samples because k is 0 after its frame lock. When the count reaches W
in settling, the RETRY window has not run out and no header is being read,
the path re-seeds the line:

- PATH_FCW takes the recorded total and PATH_INTEGRATOR is cleared. The
  carrier seed runs in its warm form with a rate bound of zero, so it sets
  the loop phase only, and the carrier loop takes its acquisition gear;
- frame sync restarts, so frame lock falls and the burst being read ends
  with burst abort, and the carrier loop hunts again with the path's hunting
  M;
- PATH_STATE stays at settling and the count starts again. No search starts
  and the acquisition counters do not move. The line keeps its verdicts, its
  record, and the frame lock seen on it.

The re-seed is repeated every W until the carrier lock bit is set again, a
re-seed misses, the RETRY window ends the line or another exit is taken. A
re-seed misses when the timing lock bit is set at the re-seed and stays set
until the count reaches W again, with the carrier lock bit clear. The path
then leaves the line for a cold search instead of re-seeding it, whatever
RETRY holds. This exit is taken on the timer, so it counts in k. A re-seed
made with the timing lock bit clear, or one whose W sees that bit fall, is
followed by another re-seed. A trial never re-seeds its line. When the
carrier lock bit is set again the count starts again, and the line is then
timed as any other, so it has W to be held again.

A line left on the timer or on the line check goes to the other M = 8
candidate, Rs/M nearer the centre of the cold search, if the line came from a
cold search, the candidate lies within +-Rs/8, it has not been tried and
frame sync has not locked on the line. Otherwise a cold search starts.

The line check also reads the signal during a cold search. It counts the
input samples that come while PATH_STATE shows the cold search and the path
is not blocked, from the 129th sample after the search starts. The blocked
tag that ingest sets on its first samples after reset, before any sample has
come untagged, does not stop the count, so the first search after reset is
counted as any other. The derotator stays at ``base_fcw`` during the search,
so the reading gives the carrier's offset from ``base_fcw``. Every 512
counted samples close a quarter, which reads the centre of the matched-filter
output's spectrum over its samples. The reading has two halves:

- the recent half is the mean of the last four quarters;
- the early half is the mean of the four quarters before them, or of the
  first four quarters while fewer than eight have been counted.

A reading exists once five quarters (2,560 samples) have been counted and
read, which takes at most 57 cycles after the last sample of the fifth
quarter. A search that has not reached that at its result leaves no reading,
and its line is judged by the verdicts only. With the reset SEARCH of 16
frames an unblocked search has a reading, and with two-frame searches none has.
When the search finds a line and a reading exists, the path takes one of the
two lines Rs/M above and below the found line instead of the found line if
all of these hold:

- both halves lie more than Rs/(2M) from the found line;
- both halves lie at most Rs/(2M) from that candidate;
- the candidate lies within +-(Rs/8 + Rs/(64M)).

PATH_FCW then shows the candidate, the search result is otherwise handled as
for the found line, and the candidate counts as tried, so its exit is a cold
search.

The RETRY window ends every line in the same way, held, awaiting its first
verdict or neither. It counts ticks from the search result, the other-line
retry or the fall of frame lock, and not from the start of the hold. At
1 Msym/s (one symbol per tick) its reset value of 20,000 ticks therefore
covers the whole hold of a line held within 3,232 symbols of being taken,
which includes a line held at its first verdict, and at higher rates it covers
more.

A cold search that leaves a line holds the carrier loop on that line, so
frame sync can still lock on it. A search leaves a line when it starts from
warm search, settling or tracking (on the line timer, the line check, a
failed warm search or ``COMMAND[0]``), and when it starts on enable after the
path was disabled in one of those states. The searches after it that find
nothing, and a ``COMMAND[0]`` or a disable during them, keep the same line.
The first search after reset, a cold search at a return whose prediction
misses and a trial leave no line. When frame sync locks during a search that holds a line, the search is
abandoned and the path goes back to the line:

- PATH_FCW returns to its value before the search, and PATH_INTEGRATOR moves
  by the opposite step, so that their sum is kept;
- the roll-off returns to the register value and the carrier loop runs again
  on its own state, with no re-seed;
- frame sync keeps its lock and the burst it is reading;
- PATH_STATE[2:0] goes from cold search to tracking when both lock bits are
  set and to settling otherwise, with [6] set. The carrier lock bit is held
  low during a cold search and the timing window restarts at its start, so
  the path usually shows settling until both locks are back;
- the return itself moves no counter. The cold acquisitions counter skips
  the abandoned search, because it counts only a cold search that ends with
  a line, while the UW and header that gave the frame lock count as usual;
- the line counts as confirmed by frame lock, and k is cleared.

A result of the abandoned search is dropped.

When a write takes effect
-------------------------

A read returns the register as it stands in the cycle of its address
handshake. A write takes effect at the clock edge that raises
``s_axil_bvalid``. The
register holds its new value from the first cycle in which ``bvalid`` is high,
and ``irq_o`` follows an IRQ_ENABLE or IRQ_STATUS write one cycle later. The
actions of COMMAND start in that first ``bvalid`` cycle, so the counters read
zero from the cycle after it. The units sample their configuration
continuously. The point at which a field
changes behaviour is:

- thresholds (blockage, UW, erasure, lock, warm-search peak) apply to the next
  comparison;
- the UW miss limit applies from the next UW search that starts in lock (after
  a valid header, a failed header or a missed set of candidates);
- loop gains apply to the next loop update, so a change during acquisition
  acts on the running loop;
- the roll-off applies when the acquisition controller next loads the matched
  filter set, which is at the end of a cold search, and M_acq, the search
  frames and the window apply to the next search started;
- the timing block length and TIMING.squared apply at the next timing
  restart, or at once while the window is empty after reset;
- TIMING_RATE.span applies from the first full-window estimate after the
  next cold search start, and the clamp to the next slope taken;
- GAP and PHASE_GAP are compared with the age (see Gap limits) when the
  blockage ends, so a write applies to the next return;
- BASE_FCW applies at the next cold search;
- CTRL.carrier select restarts a running path at once and is latched at its
  prediction (see Offset store learning), and a change while blocked applies
  at the return;
- STORE applies at the next tracking update;
- SEARCH_WINDOW and STORE_ERROR apply to the stale age within 101 cycles (see
  the offset store window);
- CTRL.enable cleared holds the path idle, with both loops held, PATH_STATE
  [4] to [6] at 0 at most 4 cycles after the first ``bvalid`` cycle, and frame
  sync held so that no UW is hunted and no header
  accepted (a burst whose payload is read is aborted), and setting it starts
  a cold search at the path's next sample. When the path was disabled in
  warm search, settling or tracking, that search holds the carrier loop on
  the line the path had, and a frame lock during it takes the path back to
  that line with the burst frame sync reads (see Line timer);
- COMMAND[0] restarts acquisition of every path from a cold search. The open
  burst is aborted, and the deinterleaver keeps its frames. As after enable,
  a path restarted in warm search, settling or tracking goes back to the
  line it had on a frame lock during that search.

Requests that meet
------------------

- A W1C write to IRQ_STATUS in the same cycle as a hardware set of the same bit
  leaves the bit set, so no event is lost.
- A counter read in the same cycle as its increment returns the value before
  the increment, and the increment is kept.
- A statistics clear in the same cycle as an increment leaves the counter at
  zero.
- A write and a read presented together are served independently. The read
  returns the register value before the write.
- Reports from two paths in the same cycle are queued, path 0 first. In the
  diversity build a selection report in the same cycle as path reports is
  queued after them.
- A register write to STORE_FCW, STORE_DRIFT or STORE_INFO of an offset store
  entry in the same cycle as a hardware write of that entry (a confirm or a
  tracking update) is applied, and the hardware write is dropped. A tracking
  update reads its entry at the tick and writes it five cycles later, so a
  register write to the entry within that time also drops the update. The next
  tracking update comes 2^U ticks later. Writes to different entries in one
  cycle are both applied.
- A read of an offset store word in the same cycle as a write of its entry
  returns the value before the write.

Reset
-----

While ``rst_ni`` is low, and in the first cycle after the synchronized reset
is released, no channel accepts a transfer. ``s_axis_sample_tready``,
``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` are low,
``m_axis_data_tvalid``, ``m_axis_report_tvalid``, ``s_axil_bvalid``,
``s_axil_rvalid`` and ``irq_o`` are low, and every register returns to its
reset value. The block has one reset, so a reset clears everything: frames in
the deinterleaver, codewords in the decoder, queued reports, counters and the
acquisition state. After reset each path is idle until its first sample, which
starts a cold search with the registers as written before it.
