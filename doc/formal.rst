Formal proofs
=============

The ordering and flow-control rules that simulation misses most easily are
also checked with SymbiYosys, at small sizes. Each proof has one harness and
one ``.sby`` file in ``dv/formal``. The harness drives the unit from free
inputs within the rules of its environment, follows one item chosen freely
by the solver (a byte, a codeword or a FIFO entry), and checks it with
immediate assertions, because Yosys reads immediate assertions and no
implications or sequences. Every property is also written as a concurrent
assertion in the bound checker of the unit (``dv/sva``), so it runs in every
Verilator simulation of that unit.

``make formal`` runs every proof with ``dv/formal/run_formal.py`` and passes
only when each one ends PASS. FAIL, ERROR, UNKNOWN and a timeout fail the run,
and a proof is cut after 900 s. A proof listed in
``dv/formal/known_failures.txt`` (a comment line with the reason above the
proof name) is reported as a known failure instead. A listed proof that passes
fails the run, so the list stays current. The runner prints each proof with
its bound, wall time and CPU time, and writes the table to
``build/formal/summary.txt``.

Engines
-------

- ``abc pdr`` gives an unbounded proof, written "proved" below.
- ``abc bmc3`` gives a bounded proof from reset, and the depth is the number
  of cycles checked. We use it where PDR did not close within a few minutes.

The harnesses of the larger units flatten and map the design in their script
and turn every unknown constant (``'x``) into a free value, because the AIGER
writer refuses unknown bits. A free value covers every value the simulator
could pick, so this only widens what is checked.

Stand-ins
~~~~~~~~~

Some proofs replace a block by a smaller model with the same ports. Each is
in ``dv/formal`` and is used by the proofs that name it.

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - File
     - Replaces
     - Model
   * - ``bgl_gf256_mul_free.sv``
     - ``bgl_gf256_mul``
     - The product is a free value every cycle.
   * - ``bgl_ram_1r1w_free.sv``
     - ``bgl_ram_1r1w``
     - A read returns a free word.
   * - ``bgl_ram_sp_tracked.sv``
     - ``bgl_ram_sp``
     - Keeps only the word at a free address held from reset (the harness
       input ``track_word_i``) and returns a free word elsewhere.
   * - ``bgl_fifo_capped.sv``
     - ``bgl_fifo``
     - The byte and control FIFOs of the selector's skew buffer hold four
       entries. The control FIFO is assumed never pushed when full, so the
       proof keeps to streams with at most four control tokens waiting per
       path. Other FIFOs keep their depth.

Results
-------

The times were measured with ``make formal``, two proofs at a time, on a
loaded eight-core machine, so the wall times are long. They were recorded in
commit ``edc44ba``, whose RTL and harnesses are those of its parent. The whole
run took 4.1 CPU-minutes (249 s) and 4.2 minutes of wall time. In the ``make
ci`` run on ``a4d0fa1`` all ten proofs passed, and the formal stage took 3.2
CPU-minutes beside the other stages. The ``deinterleaver_backstop`` row comes
from a later ``make formal`` run of all eleven proofs, made when that task and
the delivery check were added, in which the whole stage took 149.0
CPU-seconds and the ``deinterleaver`` proof 34.4.

.. list-table::
   :header-rows: 1
   :widths: 26 34 14 12 14

   * - Proof
     - Size
     - Bound
     - CPU s
     - Engine
   * - ``fifo_depth3``
     - ``bgl_fifo``, 2 bits, depth 3
     - proved
     - 1.3
     - abc pdr
   * - ``fifo_depth4``
     - ``bgl_fifo``, 2 bits, depth 4
     - proved
     - 1.9
     - abc pdr
   * - ``axil``
     - ``bgl_regs_axil``
     - proved
     - 1.8
     - abc pdr
   * - ``report``
     - ``bgl_report``, two paths, FIFO depth 2
     - proved
     - 2.0
     - abc pdr
   * - ``div_select_input``
     - one selector input, byte FIFO 4, control FIFO 4
     - proved
     - 7.9
     - abc pdr
   * - ``div_select_matched``
     - ``bgl_div_select``, RS(3,1) bursts, complete copies
     - depth 24
     - 9.3
     - abc bmc3
   * - ``div_select_events``
     - the same with missing and aborted copies
     - depth 11
     - 13.8
     - abc bmc3
   * - ``deinterleaver``
     - n of 3 or 4, p = 2, m and D of 1 or 2
     - depth 24
     - 61.0
     - abc bmc3
   * - ``deinterleaver_backstop``
     - the same with frames cut short and a free backstop expiry
     - depth 24
     - 28.4
     - abc bmc3
   * - ``rs_decoder_order``
     - RS(3,1), free products and buffer words
     - depth 34
     - 91.1
     - abc bmc3
   * - ``rs_decoder_latency``
     - the same with the output never stalled
     - depth 34
     - 58.7
     - abc bmc3

What each proof shows
---------------------

bgl_fifo
~~~~~~~~

An entry pushed in a cycle chosen by the solver leaves at exactly the pop
that has as many pops before it as there were entries ahead of it, with its
data. So no entry is lost, duplicated or reordered. The count stays within
the depth, moves by push minus pop, and ``in_ready_o`` is low when full, so
no push is taken when full. The checker ``bgl_fifo_sva`` keeps a reference
copy of the FIFO contents and checks every pop and the count against it in
every simulation.

Selector skew buffer
~~~~~~~~~~~~~~~~~~~~

``bgl_div_select_input`` is driven with any token of any kind every cycle,
verdict kinds and the unused kind 7 included, and with free pops. Neither
FIFO is ever pushed when full, although the control FIFO is pushed without
looking at its ready (START reserves room for END and the verdict). Every END
or ABORT entry carries the number of bytes its burst put into the byte FIFO,
and the count of MISSING entries never exceeds the FIFO count. The same
checks run in ``bgl_div_select_input_sva``.

Selector
~~~~~~~~

Both paths send the same bursts (one frame each, n = 3, m = 1, D = 1) with
free data, erasure flags and reliabilities, free verdicts, and a token every
cycle. In ``div_select_events`` each path may also report a burst missing or
cut it short. The timeout register is a free value held from reset. The
symbol pulses are held low, which no depth here could tell apart from
pulses, because the verdict limit needs 104 of them.

- The output keeps its grammar: START, the burst's bytes, then END and a
  verdict, or ABORT, and MISSING alone. Each byte carries the descriptor of
  its burst and END comes after exactly P bytes.
- Bursts leave in key order and each at most once.
- A byte chosen by the solver (burst and index held from reset) leaves as
  one of the copies sent for that position, with its erasure flag.
- A burst whose START has left sends its last token within 9 cycles, which
  is GAP (P + 2) + 4 with GAP = 1 and P = 3. In ``div_select_events`` this
  check can only fail past the depth, so it holds there vacuously.

``bgl_div_select_sva`` checks the grammar, the key order and that every byte
is the chosen copy in every simulation. It checks the end bound while both
paths send at least every second cycle, as GAP (P + 2) + 4 with GAP = 2.

Deinterleaver
~~~~~~~~~~~~~

Whole frames are sent, each burst as START, P bytes, END and a free verdict
(clean or slipped), or a missing-burst token for a burst after the first.
Every frame takes the next counter and a free code, so every frame boundary
is a code change, and a token is sent every cycle. The output is stalled
freely. The solver picks one byte. The harness checks that frames leave in
the order they came, each as the walk of its own code (``cw_first``,
``cw_last``, ``frame_first``, n and p on every beat), that the byte leaves
exactly once, after its verdict, at its place i·C + c in codeword order, and
that it carries its data and erasure flag, or 0x00 erased after a slip. The
proof keeps to streams that never find both banks busy, since a dropped
frame leaves nothing. ``bgl_deinterleaver_sva`` checks the same rule in
simulation against its shadow of every received byte.

A frame is closed at the latest by the next frame's start or by its last
verdict, and while the next frame to leave is closed, ``cw_valid_o`` must not
stay low for eight cycles in a row. A frame whose bank is never closed fails
this check within the depth. The order checks alone would miss that fault,
because the harness assumes that no frame overflows, and with one bank lost
the start after the next frame overflows before that frame can leave. In
simulation the write checker asserts that a new frame and an expired backstop
close the bank of the live frame, and ``bgl_deinterleaver_sva`` that an idle
read walk takes up a readable bank at once.

``deinterleaver_backstop`` also cuts a frame after any verdict, so that its
later bursts get no token and it stays open until the next frame's start. The
backstop cannot count D · (160 + 8P) symbol pulses within the depth, so its
script drives the write side's expiry flop from the harness (``connect`` in
Yosys), and the count and limit are not part of this proof. The expiry is
free in the decision cycle of the first start after a cut, and in that of a
verdict, after which the next frame starts. A verdict that meets the expiry
is not taken, so the tracked byte of that burst must leave as 0x00 erased.

RS decoder
~~~~~~~~~~

Codewords of RS(3,1) with free data and erasure flags enter under free
valid, and the output is stalled freely (``order``) or never
(``latency``). The harness follows one codeword chosen by the solver.

- It leaves in its turn after the codewords before it, with exactly k data
  bytes, ``out_last_o`` on the last, and its own erasure count and
  ``frame_first`` in TUSER. No byte leaves before a codeword has been taken
  whole.
- A codeword that finds the decoder empty at its first byte sends its first
  byte within 16 + n + p + min(f, p) + p/2 cycles of the edge that took its
  last byte, the latency of an idle decoder in the RS decoder description
  with p/2 for the Berlekamp-Massey length, because the products are free.
- ``m_axis_data`` holds TVALID, TDATA, TUSER and TLAST while TREADY is low.

``bgl_rs_decoder_sva`` checks the order, the k bytes, the status and the
idle latency on every codeword of every simulation.

AXI4-Lite
~~~~~~~~~

``bgl_regs_axil`` runs with free channel inputs and a free register file
behind it (errors, read data, late reads). No channel is ready in reset. A
write is applied once, after both its beats and with their contents, and
answered by one B beat with its own response. A read is answered by one R
beat with the data and response of its accept cycle, at most two cycles
later. There is at most one write and one read in hand, so responses keep
request order. B and R hold their payload until taken. The same properties
are in ``bgl_regs_sva``.

Report stream
~~~~~~~~~~~~~

``bgl_report`` of the diversity build runs with free path and selection
reports, free events and free TREADY, and a report FIFO of two packets.
``m_axis_report`` holds TVALID, TDATA and TLAST while TREADY is low, and
TLAST is on every fourth beat. ``bgl_bdm_sva`` checks the same at the top
level, and the same hold rule for ``m_axis_data``.

Not proved
----------

- Every bounded proof holds only up to its depth. We checked that each one
  reaches its point by weakening a copy of its harness until it failed
  (recorded in commit ``fa25f13``). The deinterleaver proof follows a byte of the second frame, after the code
  change, out of the unit by step 20. The RS order proof sees a codeword that
  waited behind another leave by step 28. The RS latency bound is met with no
  cycle to spare by step 26. The selector proof sends a chosen byte of the
  second burst by step 12. ``deinterleaver_backstop`` fails at step 16 on a
  copy of the write side whose new-frame tokens close the live frame only
  while its backstop has not expired, and at step 14 on a copy of its harness
  that expects a verdict meeting the expiry to be taken.
- Deinterleaver: pauses in the token stream (a task with pauses did not reach
  the first output within ten CPU-minutes), aborted bursts, a missing burst
  0 (so a new frame's missing burst at the backstop is left to simulation),
  frame identity for late or repeated bursts, the backstop's count and limit
  (symbol pulses held low, the expiry free in ``deinterleaver_backstop``),
  overflow, frames over 16 bytes and reset after the start.
- RS decoder: the decoded values (the products are free), codes other than
  RS(3,1), and the latency of a codeword that waits behind others.
- Selector: pauses in the path streams, skew beyond the capped FIFOs, the
  force rule, the verdict limit and the symbol stand-in, header mismatches
  and late bursts.
- ``bgl_fifo`` at depths other than 3 and 4, and the skew FIFOs at their own
  depths (192 and 16). PDR did not close the selector input with its control
  FIFO at 16 entries within a few minutes, so only four entries are proved.
- ``bgl_report`` with its own report FIFO depth of eight.

The harnesses of the selector and the deinterleaver send the unused token
kind 7 as a verdict that keeps the burst only with ``UNVERIFIED = 1``, which
the ``deinterleaver`` proof and the ``matched`` and ``events`` tasks of the
selector proof set.
