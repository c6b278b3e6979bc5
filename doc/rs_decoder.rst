RS decoder
==========

``bgl_rs_decoder`` corrects errors and erasures in shortened RS(n, k) codes over
GF(256) and sends the k data bytes of each codeword with its status. It is a
pipeline of six stages. Each stage works on its own codeword and hands its
result to the next stage through a result register with a valid and a take
signal. A stage takes a new codeword in the same cycle as its own result is
taken, so no stage loses a cycle at the hand-over. The codeword bytes wait in a
buffer from the input stage to the output stage.

.. code-block:: text

   cw_i ─► syndrome ─► Forney ─► Berlekamp- ─► errata ─► Chien and ─► status ─► output ─► out_*
           + erasure   syndromes  Massey                 Forney        FIFO      stage
           locator                                       values          ▲         ▲
             │                                              │            │         │
             └──────────────► data ring (256 words) ────────┼────────────┼─────────┤
                                                            └──► error ring (128 words)

Supported codes are p = n - k from 2 to 32 and n from p + 1 to 255, with
the field polynomial 0x11D, alpha = 2 and first consecutive root alpha^0.
Byte 0 of a codeword is sent first and is the highest power, so byte i sits at
location X = alpha^(n-1-i). A shortened code is a full code with leading zero
bytes that are never sent.

Ports
-----

==================  =====  ============  =================================================
Port                Dir    Type          Meaning
==================  =====  ============  =================================================
``clk_i``           in     1             clock
``rst_ni``          in     1             active-low asynchronous reset
``cw_valid_i``      in     1             codeword beat valid
``cw_ready_o``      out    1             beat taken when both are high, low in reset
``cw_i``            in     cw_beat_t     byte, erased flag, cw_first, cw_last,
                                         frame_first, n and p, on every beat
``out_valid_o``     out    1             data byte valid
``out_ready_i``     in     1             data byte taken when both are high
``out_data_o``      out    8             data byte
``out_user_o``      out    data_tuser_t  codeword status, the same on every byte
``out_last_o``      out    1             last data byte of the codeword
``cw_done_o``       out    1             one-cycle pulse when a codeword's status is final
``cw_failed_o``     out    1             with ``cw_done_o``: the codeword failed
``cw_corrected_o``  out    1             with ``cw_done_o``: at least one byte was changed
``cw_erasures_o``   out    8             with ``cw_done_o``: erasure flags in the codeword
==================  =====  ============  =================================================

Every output is driven by a flop, except ``cw_corrected_o``, which is the OR
of the registered corrected count. ``cw_ready_o`` is a flop that is low during
reset and rises in the first cycle after it. The input beats must follow the
codeword stream rules (cw_first on byte 0, cw_last on byte n - 1, n, p and
frame_first unchanged within a codeword, 2 <= p <= 32, p < n). The checker
asserts them.

Stages
------

Input stage (``bgl_rs_syndrome``)
   A two-beat skid buffer takes the port, so ``cw_ready_o`` is registered.
   The beat then moves into a register together with alpha^(n-1) from a
   256-entry location ROM indexed by n. From there each byte updates the 32
   syndromes by Horner's rule (S_j = S_j alpha^j + r), whatever p is, and an
   erased byte multiplies the erasure locator by (1 + X x), where X steps by
   alpha^-1 per byte. Bytes are packed eight to a word and written into the
   data ring. At cw_last the syndromes, the locator of degree f, the erasure
   count f and the codeword's n, p, frame_first and ring base go into the
   result register. The stage stalls a first byte until the ring has room for
   the codeword, and a last byte until its result register is free.

Forney syndromes (``bgl_rs_forney_syn``)
   T(x) = S(x) Lambda_e(x) mod x^p, one locator term per cycle. The take loads
   T = S, because the constant term of the locator is 1, and each later cycle
   adds Lambda_e,c x^c S(x) with 32 multipliers, for c = 1 .. min(f, p).
   Terms of T from x^p up are not used by later stages.

Berlekamp-Massey (``bgl_rs_bm``)
   The errors-only problem is the sequence T_f .. T_(p-1). The stage runs the
   reformulated inversionless algorithm: an array holds the product of the
   current locator and T, advanced by one coefficient per step, so the
   discrepancy is always element 0 and each step is a multiply and an XOR per
   term (about 100 multipliers). The first f steps only shift the array, which
   skips T_0 .. T_(f-1), and the next p - f steps are iterations. The result is
   the error locator sigma (17 terms) and its register length L.

Errata (``bgl_rs_errata``)
   The errata locator Psi = sigma Lambda_e (33 terms) and the evaluator
   Omega = sigma T mod x^32 (32 terms) are built one sigma term per cycle,
   min(L, p/2) + 1 terms. The stage also sets the degree L + f and the flag
   2L + f > p.

Chien search and Forney values (``bgl_rs_chien``)
   Positions are searched from x^0 (the last parity byte) to x^(n-1) (byte 0),
   one per cycle, with term j of Psi and Omega multiplied by alpha^-j each
   cycle. Omega terms from x^p up are cleared when the codeword is taken. At
   x = X^-1 the value is Y = Omega(x) / (x Psi'(x)), and x Psi'(x) is the sum
   of the odd terms, so one inverse ROM read and one multiply give the value.
   A four-stage tail (sums, root test and inverse, value, collection) counts
   the roots and the changed bytes and writes the values, eight to a word, into
   the error ring. A new codeword enters the search in the cycle after the last
   position of the previous one, while the tail is still finishing it. The
   status (failed, corrected count, erasures, frame_first, ring bases) goes into
   an eight-entry status FIFO. The stage admits a codeword only when the error
   ring has room for it and a FIFO entry is reserved for its status.

Output stage (``bgl_rs_output``)
   It pops a status, reads the data and error words of bytes 0 .. k-1, adds
   the error byte (unless the codeword failed) and sends the byte through a
   four-entry FIFO and the output register. Reads are issued only while the
   FIFO has room for every read in flight, so backpressure stalls the reads
   and nothing is dropped. When the last read of a codeword is issued, its
   words in both rings are given back.

Cycle budget
------------

A codeword arrives in n cycles, so every stage must take at most n cycles per
codeword. The table gives the cycles between two takes of a stage. All of them
fit in n for every supported code (n >= p + 1, p >= 2), so the decoder takes
one byte per cycle with no overhead cycle.

=====================  =============================  =========================
Stage                  Cycles per codeword            Worst case against n
=====================  =============================  =========================
input                  n                              n
Forney syndromes       1 + min(f, p)                  p + 1 <= n
Berlekamp-Massey       1 + p                          p + 1 <= n
errata                 2 + min(L, p/2)                p/2 + 2 <= n
Chien and Forney       n                              n
output                 k                              n - 2
=====================  =============================  =========================

The longest combinational paths are a Berlekamp-Massey step (one GF multiply,
one XOR and the update select, with the discrepancy fanned out to about 50
multipliers) and the chain of take signals from the Chien stage back to the
input stall, which is a few AND-OR levels per stage. GF multipliers are an AND
array, a 15-bit carry-less XOR tree and a fixed reduction. In the unit runs
of ``make synth`` on ``15898d7`` the worst path is neither of these but the
errata result register into the subtract and add of the data ring's free-word
count, with more than 1,200 ps of slack before layout (implementation notes,
Results).
The decoder has not been laid out.

Buffers
-------

The data ring has 256 words of 8 bytes, in two ``bgl_ram_1r1w`` banks of
128 x 64 bits, and the error ring has 128 words in one such RAM. Each maps to
a ``fakeregfile_128x64``. A codeword takes ceil(n/8) consecutive words (with
wrap) in each ring. Words are allocated in codeword order and given back in
the same order, so each ring is a head pointer and a free count. The data ring
is allocated at the first byte and the error ring when the Chien stage takes
the codeword. Both are given back one cycle after the output stage issues the
last read of the codeword. RAM outputs are registered before the error byte is
added.

We use a ring of words rather than fixed slots of 256 bytes, so a short code
holds only the words it needs. The ring then holds at least one codeword more
than can be in flight at full rate, for every code:

=============  ======================  =========================  ======================
Code           Ring capacity           Peak in flight (measured)  Peak words used
=============  ======================  =========================  ======================
RS(255,223)    8 codewords (32 words)  4                          128 data, 64 error
RS(33,1)       51 codewords (5 words)  5                          25 data, 10 error
RS(3,1)        256 codewords (1 word)  8                          8 data, 4 error
=============  ======================  =========================  ======================

The peaks were measured by ``throughput_33_32``, ``throughput_255`` and
``throughput_short`` (``make test``) and recorded in commit ``da36391``.

Under backpressure the stages fill up one codeword each, the status FIFO fills,
and the input stage stops at the next first byte when the data ring is full.
No word is written before it is given back. The checker keeps its own
ownership map of both rings and asserts this (see Verification).

Failure detection
-----------------

A codeword is flagged failed when any of these holds:

- f > p, or 2L + f > p, where L is the Berlekamp-Massey register length.
- The number of roots of Psi among the n transmitted positions differs from
  L + f.

A failed codeword leaves as received, with corrected = 0.

We claim that an unflagged output is always a codeword, for shortened codes
too. Let v = L + f. With 2L + f <= p, the error locator has degree at most L
(the register truncates sigma to 17 terms, which only matters when L > 16,
and then 2L > p), so Psi = sigma Lambda_e has degree at most v <= p and
Psi(0) is not zero (a product of non-zero gamma values and 1).

1. Berlekamp-Massey gives [sigma T]_j = 0 for f + L <= j <= p - 1, since
   T_(f+m) for m = 0 .. p-f-1 is the sequence it was run on. With
   Omega = Psi S mod x^p = sigma T mod x^p, this means deg Omega < v.
2. If v roots are found among the n transmitted positions, they are
   distinct field elements (n <= 255), so Psi has exactly these v simple roots
   and the Forney denominators are not zero.
3. Let E be the error pattern with these v locations and the Forney values.
   Its syndromes S_E satisfy S_E Psi = Omega_E mod x^p with deg Omega_E < v,
   and Forney recovers each value of E from Omega_E at its location. Our values
   come from Omega at the same v points, and two polynomials of degree below v
   that agree at v points are equal, so Omega_E = Omega.
4. Then (S_E - S) Psi = 0 mod x^p, and Psi(0) is invertible, so S_E = S for
   S_0 .. S_(p-1). The corrected word r - E has zero syndromes, so it is a
   codeword.

Only transmitted positions are searched, so a root in the shortened part is
not counted, the count falls short of v and the codeword is flagged. Every
correction, parity included, lies inside the n bytes, so the k data bytes that
leave are the data of that codeword. When 2e + f <= p, the sent codeword is
the only codeword within that distance, Berlekamp-Massey finds L = e, and all
v roots are found, so the output is the sent codeword.

Because the argument holds for shortened codes as well, we have not added a
syndrome re-check stage. The bench checks the property on every codeword.

Status and TUSER
----------------

``out_user_o`` (data_tuser_t) is the same on every byte of a codeword:

=============  =====  ==========================================================
Field          Bits   Meaning
=============  =====  ==========================================================
corrected      7:0    bytes changed by the decoder among all n bytes, parity
                      included, and 0 when failed
erasures       15:8   erasure flags in the codeword (all n bytes)
failed         16     decoding failed, the bytes are as received
frame_first    17     codeword is the first of its interleaver frame
reserved       23:18  zero
=============  =====  ==========================================================

``cw_done_o`` pulses when the Chien stage writes the status into the status
FIFO, which is before the first byte of the codeword leaves. A codeword whose
erased bytes already held the right values has corrected below f.

Latency
-------

From the edge that takes the last input byte of a codeword to the edge that
sends its first output byte, into an idle decoder with ``out_ready_i`` high,
the latency is

   16 + n + p + min(f, p) + min(L, p/2) cycles.

At full rate a codeword also waits for the one ahead of it in the Chien stage.
The full-rate column was measured by the three throughput tests (``make
test``) and recorded in commit ``da36391``.

===========  ===================  ==================  ==============================
Code         Idle, e = f = 0      Idle, worst case    Full-rate stream (measured)
===========  ===================  ==================  ==============================
RS(33,1)     81                   113 (f = 32)        124 to 128
RS(255,223)  303                  335 (f = 32)        335
RS(3,1)      21                   23 (f = 2)          24
===========  ===================  ==================  ==============================

Verification
------------

The bench is in ``dv/tests/rs`` (``pytest dv/tests/rs``, part of ``make
test``). It drives ``bgl_rs_decoder`` with the checker bound, from random
initial state and on fixed seeds. Codewords are encoded with reedsolo
(nsym = p, fcr = 0, prim = 0x11D, generator = 2), and the encoding and the
field are checked against galois (GF(2^8) with 0x11D, ReedSolomon with c = 0)
at the start of the random test. Every codeword is checked as follows:

- It has k bytes, TLAST on the last and the same TUSER on every byte, with
  the erasure count and frame_first as sent and the status pulse in
  agreement.
- If 2e + f <= p, the output is the sent data and the codeword did not fail.
- If it did not fail, the re-encoded output is a codeword that differs from
  the received word in exactly ``corrected`` bytes and lies within
  2e + f <= p of it.
- If it failed, the data is the received data and corrected is 0.
- The result agrees with the bounded-distance decode of the transaction model
  (reedsolo). It fails exactly when that decode fails, and otherwise carries
  the same data.

==================  ==========================================================
Test                What it covers
==================  ==========================================================
random_codes        120 codewords of random codes, errata below, at and beyond
                    capacity and f > p, input gaps, output backpressure
small_codes         200 codewords with n from 3 to 16
back_to_back        code changes between back-to-back codewords
backpressure        output ready a quarter of the time in long runs
erasure_limits      f = p - 1, p, p + 1, 40 and n, including every byte erased
throughput_33_32    RS(33,1) at full rate, asserts at least n/(n+1) bytes per
                    cycle in and at most n + 1 cycles per codeword out
throughput_255      the same for RS(255,223)
throughput_short    the same for RS(3,1)
latency             idle-decoder latency against the formula above
reset_mid_traffic   reset under traffic, a beat offered in the first cycle
                    after reset, then a fresh stream
==================  ==========================================================

The measured input rate is 1.000 byte per cycle in all three throughput
tests (recorded in commit ``da36391``).

The checker ``bgl_rs_decoder_sva`` asserts the port handshakes, the input
framing, a steady TUSER within a codeword, that every stage result is held
until taken, that neither FIFO is pushed when full, and ownership of both
rings. An allocation only covers free words, every write and read hits an
owned word, and a release gives back owned words in order.

The decoder is synthesized and timed with the other units (see Implementation),
and its line and branch coverage is reported by ``make coverage``. ``make
formal`` proves codeword order, k data bytes per codeword and an idle latency
bound at RS(3,1) with the multiplier and the buffer left free (see Formal
proofs). The ring ownership properties are asserted in simulation only and have
no proof.
