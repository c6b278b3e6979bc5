# Mutants

`mutants.tsv` holds deliberate test bugs: one-line RTL faults drawn once by
`draw.py` (lines chosen with `shuf`, half of them control lines, each fault the
first operator of a fixed list that matches the line). They are only ever
applied to a copy of the tree in `build/mutants/`, never to the product.

`run_mutants.py --ci` runs the rows of the units listed in `enabled.txt`
against the test named in the row. A mutant is killed when that test fails. A
mutant that does not build is no kill; its row leaves the table, as does a row
whose line is gone. A failed Verilator or C++ build leaves a marker in its
build folder, and the row is then reported as not building, whatever the test
reported. Each row's line gives its wall and CPU time. A survivor needs a new test or a proof of equivalence, and
at most two may be waived in `waivers.tsv`, each with a reason. A survivor
proved equivalent by `prove_equivalent.py` (eqy) is listed in `proved.tsv`.
`make prove` runs every proof listed there and fails when a proof does not
pass or cannot run (a missing tool, row or line). It is not part of `make ci`,
because the M16 proof alone took 20 minutes (25 CPU-minutes) on a loaded
8-core machine.

A row that differs from its unit only in states the unit never reaches
cannot be proved by eqy with its registers matched, because eqy takes the
matched registers as free inputs. When the states are those of a small state
machine, the row is listed in `MACHINE_PROOFS` of `prove_equivalent.py`. Its
state registers are left unmatched on both sides and the ports that decode
them are bound, so one partition holds the whole machine of each side, and
ABC's PDR proves it (see Row M64). Otherwise the row is listed in
`SBY_PROOFS` with its own SBY harness, which proves on the original unit that every reachable state
gives the mutated line the same result as the original line. The harness
carries the mutated line itself, so the script refuses the proof when the
row's new text differs from it.

A proof normally elaborates the unit flattened with everything below it. A
unit whose flattened proof does not finish can have its children listed in
`BLACK_BOXES` of `prove_equivalent.py`. Both sides then read those children as
black boxes from the same unchanged files, and eqy proves the inputs of each
instance equal and takes its outputs as inputs shared by both sides. A child
defined in the mutated file is refused.

The register file, report, interrupt and counter units are tested only at the
top level, so their rows name short top-level tests as the catching tests, and
each of their mutants builds the whole block. The simulator builds name their
sources relative to the build folder, so a copy's model text differs from the
tree's only where the mutant changed it, and ccache serves the other files. The
build of a top-level row then takes about one CPU-minute, most of it in
Verilator, where a whole build took about four CPU-minutes (both on a loaded
8-core machine).

## Line check and relocation

Before any row runs, `run_mutants.py` checks that the old text of every row
of the table is on the row's line, and fails naming each row that is not.
A mutant is applied at the row's line only. When the lines of a file move,
for example after a merge, the rows are moved with

```
.venv/bin/python dv/mutants/run_mutants.py --relocate M48,M50
```

which gives each named row the one line within 60 lines of its old line
that holds its old text. It leaves a row where it is and fails when no line
or several lines in that window hold the text. The rows that moved are
written back to `mutants.tsv`, which is then committed. Relocating a row is
not a new draw: the fault, the old and new text and the catching test stay
as drawn, and only the line number follows the text.

Up to the line check, a row was applied to the line holding its old text
nearest to its recorded line, so a row whose text appears more than once
could land on another line. When the check was added, 24 rows were off
their lines. We moved each to the line its text moved to by following its
file's history from the commit where the row's line last held the text
(a diff of the two versions, with the lines around each line compared).
Three rows had run on another line holding the same text. M06 and M32 ran
on the reset branch's copy of their line, and M01 on the reset condition of
another register block:

| row | drawn line now | line it ran on | run again on its own line |
|---|---|---|---|
| M01 | `bgl_timing_tracker.sv` 558 (lock detector) | 326 (pipeline flags) | killed |
| M06 | `bgl_frame_payload.sv` 108 (default in the clocked branch) | 103 (reset) | killed |
| M32 | `bgl_timing_est.sv` 226 (default in the clocked branch) | 224 (reset) | killed |

## Unmutated runs of the killing tests

A kill counts only when the test that failed on the mutant passes on the
unmutated tree. After the rows, `run_mutants.py` takes from each killed
row's log the first failed test (the rows run with `-x`) and runs each such
test once on the tree itself. A killed row whose log names no failed test,
or whose test fails unmutated, fails the run. Survivors need no such run.
The run uses the tree's own builds, which `make ci` has made for its test
stage, so it costs the simulation of each distinct killing test and a
Verilator pass that finds the model up to date.

For the ten new rows below the six distinct killing tests took 32
CPU-seconds on a loaded 8-core machine (2 to 15 each). For the whole table
we expect about 29 distinct killing tests with about 170 seconds of
simulation by `dv/tests/durations.json`, about 3 to 5 CPU-minutes. That
figure is an estimate and was not measured, because the whole table was not
run.

## Rows M51 to M60

These rows were drawn from the likelihood weight (`bgl_demap_quality` and the
demapper that uses it) and the selector's input, reader and verdict units,
ten rows with five of them on control lines, and committed before their first
run. No line of `bgl_div_select_verdict` was drawn. Each row was then given
the one existing test that should see its fault, also before any run. CPU
seconds are per row with its build in its copy, on a loaded 8-core machine.

| row | line | fault | test | result | CPU-s |
|---|---|---|---|---|---|
| M51 | `bgl_div_select_reader.sv` 78 | `busy_o` in every state but READ_LIVE | `test_div_select[key_order]` | killed | 41 |
| M52 | `bgl_demap_quality.sv` 432 | a written slot is never valid | `test_carrier[weight_fill]` | killed | 63 |
| M53 | `bgl_demapper.sv` 448 | upper fourth-power sum added on any symbol | `test_carrier[esn0_m2m4]` | killed | 72 |
| M54 | `bgl_div_select_input.sv` 65 | input register reset inverted | `test_div_select[key_order]` | killed | 41 |
| M55 | `bgl_div_select_reader.sv` 184 | verdict flags not cleared when a copy is taken | `test_div_select[abort_after_slip]` | killed | 34 |
| M56 | `bgl_div_select_input.sv` 101 | control FIFO room inverted | `test_div_select[missing_and_aborts]` | killed | 35 |
| M57 | `bgl_demap_quality.sv` 168 | amplitude product read as negative | `test_carrier[weight_fill]` | killed | 69 |
| M58 | `bgl_demap_quality.sv` 259 | energy sum read as negative for the leak | `test_carrier[weight_fill]` | proved equivalent | 73 |
| M59 | `bgl_div_select_input.sv` 150 | START leaves a verdict due | `test_div_select_stray` | killed | 37 |
| M60 | `bgl_div_select_reader.sv` 102 | control head never popped | `test_div_select[key_order]` | killed | 41 |

Three rows survived their first test, and one more survived a new test:

- M55 survived `cut_burst_verdict_dropped`, two verdict tests and
  `random_events` (51 CPU-s). The stale flags show only when a copy reaches
  READ_DONE with no verdict of its own after its path's previous burst had
  one. The new case `abort_after_slip` sends a SLIPPED burst and then a burst
  whose path 0 copy supplies bytes and aborts, and it checks the model's
  CLEAN verdict of the other copy.
- M56 survived `key_order` (43 CPU-s), which sends no MISSING token. It now
  names `missing_and_aborts`.
- M58 survived `weight_fill` (73 CPU-s). The sign bit's weight 2^30 divided
  by 64 is 2^24, which the truncation to the 24-bit leak drops, so the two
  lines differ only for an energy sum of 2^30 - 32 or more. With symbols
  three cycles apart or slower, as the carrier specification states, the sum
  stays at most 64 (2^24 - 1). The SBY harness
  `bgl_demap_quality_leak_formal.sv` proves that bound by k-induction at depth
  4 and shows the mutated leak equal to the original in every such state (2
  CPU-seconds). As a check that the proof is not vacuous, it was run once
  without the bound assertion, and once without the spacing assumption and
  the two helper assertions that follow from it. Both ended in a failed
  induction step.

  An attempt on `8c02d0a` to prove M58 with eqy instead did not succeed, so
  the row keeps its SBY proof. A wrapper dropped every symbol offered within
  two cycles of the last one taken, the rounding of the energy leak was left
  unmatched on both sides, and the partitions of `energy_leak_q` and
  `saturate_o` were amended with the gold logic of the energy sum, the fill
  count, the valid pipeline and the wrapper's spacing. The sum then lives
  inside those partitions instead of being a free input. We ran the SBY
  script that eqy wrote for the `energy_leak_q` partition by hand:

  - Induction at depth 4 passed its base case and failed its step (2
    CPU-seconds). Its trace starts from a sum of 2^30 - 95 with a fill count
    of 127, which no run from reset reaches, and grows the sum into the range
    where the two leaks differ.
  - ABC's PDR in place of induction ran into the 25-minute timeout at frame
    138.

  Induction of any depth would fail the same way, because such a state holds
  through idle cycles (a conclusion by reasoning, not run). eqy builds a
  partition from the drivers of its matched nets, so an assertion in the
  design never reaches it and the bound cannot be given as an invariant. Only
  an engine that finds its own invariant can close the step. PDR on the SBY
  harness without its helper assertions had not ended after 15 minutes either.

- M59 survived `cut_burst_verdict_dropped` (41 CPU-s) and a first version of
  `stray_verdict_dropped` that placed its stray verdict after END (33 CPU-s).
  The fault is seen only when a verdict arrives inside a burst, which a path
  never sends. The selector specification drops such a verdict, and the
  stream checker flags it, so `test_div_select_stray.py` builds the selector
  without `bgl_div_select_sva`. The case places a stray verdict inside a burst
  and another after the burst's verdict while the control FIFO fills to
  exactly 16 entries, and checks the model's output with no drop.

## Rows M61 to M70

These rows were drawn with `draw.py` over the logic merged last, in two
draws, each committed before its first run: four over the timing tracker and
frame lock (M61 to M64), then six over the offset store and the controller
with its timers (M65 to M70). The carrier lock detector was in the second
draw's units, and no line of it was drawn. Five of the ten rows are on
control lines. CPU seconds are per row with its build in its copy, on a loaded
8-core machine.

| row | line | fault | test | result | CPU-s |
|---|---|---|---|---|---|
| M61 | `bgl_frame_lock.sv` 245 | a rotated UW in lock readies a confirm | `test_frame_lock`, `test_frame_sync` | killed | 23 |
| M62 | `bgl_timing_tracker.sv` 356 | reset branch taken out of reset | `test_timing` | killed | 27 |
| M63 | `bgl_frame_lock.sv` 338 | fallback UW position before the anchor | `test_frame_lock`, `test_frame_sync` | killed | 27 |
| M64 | `bgl_frame_lock.sv` 221 | `from_hunt_q` resets to 1 | `test_frame_lock`, `test_frame_sync` | survived, proved equivalent (Row M64) | 88 |
| M65 | `bgl_offset_store.sv` 474 | a confirm marks every entry but the selected one | `test_store` | killed | 26 |
| M66 | `bgl_offset_store.sv` 289 | reset branch taken out of reset | `test_store` | killed | 27 |
| M67 | `bgl_acq_ctrl.sv` 484 | tracking lock whenever not blocked | `test_ctrl` | killed | 25 |
| M68 | `bgl_acq_ctrl.sv` 135 | the timing lock is not marked stale at a restart | `test_ctrl` | killed, then left the table (line gone) | 37 |
| M69 | `bgl_acq_timers.sv` 222 | the window clamp also taken at a window equal to it | `test_ctrl` | survived, proved equivalent with eqy | 60 |
| M70 | `bgl_acq_ctrl.sv` 365 | the hunting M reseed on every action but a warm result | `test_ctrl` | killed | 54 |

M69 clamps the warm window with `>=` instead of `>`, and at a window equal
to the clamp both forms load the clamp. `prove_equivalent.py M69` proves it
with eqy (sby strategy, smtbmc and bitwuzla at depth 4) in 39 s.

## Removed and added rows

M05, M12, M13 and M21 left the table because their lines are gone from
`bgl_frame_sync`: that logic moved to `bgl_frame_lock` when the frame sync was
split. Their replacements M47 to M50 were drawn from `bgl_frame_lock` and
`bgl_frame_sync` with the frame sync tests as catching tests. M47 (the window
index step) and M63 (the fallback UW end) left the table when their lines went
from `bgl_frame_lock`, which now merges the flywheel's candidates of two sets
in time order.

M68 left the table when its line went from `bgl_acq_ctrl`: the four stale
flags of the controller are now instances of `bgl_acq_stale_flag`, whose set
line no row was drawn on.

The catching tests of eight rows were changed after they survived, because
the tests named at the draw cannot see their faults. M55, M56 and M59 are
described under Rows M51 to M60. The other five:

- M35 names the top-level register test `status_after_traffic` instead of
  the reset value and access tests.
- M36 named `write_data_before_address` and survived it. It now names the
  three tests of `dv/tests/top/test_write_order.py`, which hold the next
  write address while the block still holds one.
- M39 names the diversity-build test `both_clean`, which checks one selection
  report per burst, instead of a single-path report test.
- M48 and M49 (frame lock held at reset) name the frame lock test from reset
  instead of the frame sync tests, which check the lock only at their end.

Seven killed rows were later narrowed to the one test of their former list that
kills them at the lowest cost. Each was run again after the change and killed.
The RS rows named every RS decoder test, so they ran `random_codes` first. M09
and M26 stall the decoder, and `latency` has the shortest cycle watchdog. M32
named every timing test and was killed only by the last,
`first_estimate_after_reset`. Those runs of M32 changed the reset branch's copy
of its line (see Line check and relocation). On its drawn line M32 is killed by
`first_estimate_after_reset` too (40 CPU-s). M33 named `register_access`, which passes on it,
ahead of `write_effect_cycle`.
CPU seconds are per row with its build, measured on a loaded 8-core machine:

| row | test now | before | now |
|---|---|---|---|
| M02 | `test_rs[throughput_short]` | 36 | 13 |
| M09 | `test_rs[latency]` | 204 | 38 |
| M11 | `test_rs[throughput_short]` | 45 | 15 |
| M14 | `test_rs[small_codes]` | 66 | 19 |
| M26 | `test_rs[latency]` | 201 | 34 |
| M32 | `test_timing[first_estimate_after_reset]` | 221 | 20 |
| M33 | `test_directed[write_effect_cycle]` | 61 | 31 |

## Top-level rows

The top-level rows M33 to M42 were run once on a copy of the working tree.
M33, M34 (`bgl_irq`), M37 (`bgl_regs`), M40 (`bgl_report`) and M41
(`bgl_counter`) were killed. M35 (`bgl_regs_status`) was then killed by
`status_after_traffic`, which clears the gained-lock interrupt while the lock
holds, and M39 (`bgl_report`) by `both_clean`, which checks one selection
report per burst. M42 (`bgl_stats`, one counter instance past the end of the
array) is proved equivalent in `proved.tsv`.

M36 (`bgl_regs_axil`) captures the write address when `awvalid` or `awready`
is high, instead of at the handshake. It is not equivalent:

- The captures with `awready` alone are harmless. `awready` is high only
  while no address is held, so `write_fire_o` is low and the next handshake
  overwrites the address before it is used.
- The captures with `awvalid` alone are not. A master may present the next
  address while the block holds the previous one (`awready` low), because that
  write's data has not arrived or because its response is held by `bready`.
  The mutant replaces the held address, and the pending write lands on the
  register of the next one.
- Reset adds no case. No address is held after reset, and an address
  presented during the first cycle is captured again at its handshake.

`write_data_before_address` sends one address at a time, so it cannot see
this. Each of the three tests of `test_write_order.py` (next address waiting
for data, a third address waiting behind a held response, and random timing
of the three write channels) failed on the mutant, where a write landed on
the register of the write after it.

M38 (`bgl_regs`, the reduction of the unused protection bits) drives nothing,
so Yosys removes it from both designs. An eqy run on the whole register file
split it into about 11,000 partitions and was stopped unfinished after 25
minutes. M38 is now proved on `bgl_regs` with `bgl_regs_axil`,
`bgl_regs_status` and `bgl_regs_store` as black boxes. That run has 518
partitions and passed in about 6.5 minutes with four jobs, and the three
proofs of `make prove` (M16, M38 and M42) passed together in 33 minutes. To
check that the black boxes hide no difference, the same setup was run once by
hand with the alignment check in the write enable of the store window inverted
in the gate, a change seen only at a black-box input. It failed at that
input's partition.

`bgl_regs` and `bgl_regs_axil` are now in `enabled.txt`, so every unit of
these rows runs in CI. `run_mutants.py --only bgl_regs_axil,bgl_regs` reports
M36 and M37 killed and M38 proved equivalent.

## Rows M24 and M25

These two rows were waived by reading the code. M25 is now proved with eqy,
and M24 keeps its waiver. Two rows thus rest on something other than a test
or an eqy proof: M24 on its waiver and M58 on its SBY proof.

M25 (`bgl_rs_bm.sv` 88) runs the generate loop of the update terms once past
its end. The extra instance reads index 32 of the 32-entry delta and theta
arrays and writes its two products past the ends of `delta_scaled` and
`theta_scaled`. It is proved in the setup of M42, with the index-oob error of
slang turned into a warning. The gate's netlist holds the extra instance, and
eqy split the unit into 2993 partitions, each of which passed. The run
(`prove_equivalent.py M25 --jobs 2` on `8c02d0a`) took 35.8 minutes of wall
time and 40.6 CPU-minutes on a loaded 8-core machine.

M24 (`bgl_deinterleaver_pack.sv` 58) resets the word flag as valid. The unit
is not equivalent at its own ports. After reset the mutant merges a first
byte of word 0 with the word register, which has no reset, where the
original starts from an empty word, so the other slots of that word differ
when it is written. The waiver rests on the byte order of the writer and on
the read side, which erases the slots of a missing burst, and neither is part
of the unit. We ran eqy on the unit twice on `8c02d0a`, about 30 seconds
each. With the
flag matched, the partition of `word_valid_q` fails. With the flag left
unmatched, the partition of `byte_merge` fails in the base case of its
induction. An eqy proof would need the deinterleaver with a model of its
writer, which we did not attempt.

## Row M64

M64 (`bgl_frame_lock.sv` 221) resets `from_hunt_q` to 1 instead of 0. It
survived the frame lock test from reset and the frame sync tests. The flag is
read only in CTRL_HEADER, which is entered only on `accept`, and every
`accept` writes the flag. Reset and `restart_i` both lead to CTRL_HUNT, so
the reset value is overwritten before it is read.

`prove_equivalent.py M64` proves this with eqy. `state_q` and `from_hunt_q`
are left unmatched on both sides, and `hunt_o`, `header_wait_o`,
`in_window_o` and `window_valid_o` are bound. These ports decode `state_q`,
and as free inputs they would let a partition enter CTRL_HEADER without an
`accept`. The flag then lies in one partition with the state machine and its
15 event outputs, which ABC's PDR proves in about a second. Every other
partition keeps the usual matching. eqy's X propagation starts the gold
registers unknown and compares only outputs the gold side defines, while the
gate registers start anywhere, so the proof holds from any reset and from any
later state that fixes the gold machine.

We ran the script and four variants of its configuration on `8fb2d6e` with
two jobs. The variants were run by hand, and two of them started both sides
from their own reset values (`init` attributes on `state_q` and
`from_hunt_q`). Wall and CPU times are eqy's own for the whole run, on a
loaded 8-core machine:

| run | start | result | wall | CPU |
|---|---|---|---|---|
| `prove_equivalent.py M64 --jobs 2` (abc pdr) | unknown | PASS, 185 partitions | 61 s | 105 s |
| abc pdr | reset values | PASS | 68 s | 120 s |
| abc pdr, ports not bound | reset values | FAIL at step 0 in `missing_token`, `hunt_again_o` and `three_windows_o` | 69 s | 123 s |
| smtbmc and bitwuzla at depth 4 | unknown | FAIL, base case passed and induction step failed in the machine partition and in `uw_blocked_q` | 88 s | 147 s |
| control, line 244 set to `from_hunt_q <= 1'b1;` | unknown | FAIL at step 2 in `hunt_again_o` | 64 s | 109 s |

The unbound run fails because `header_wait_o` is a free input there, so
CTRL_HEADER is entered with the two reset values still in the flags. The
control changes the value written on `accept`, a difference the unit can
reach, and shows that the machine partition sees it. Induction fails from a
pair of unmatched machines that disagree, which no run reaches, so only PDR,
which finds its own invariant, closes the two partitions.
