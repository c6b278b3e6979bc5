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

## Removed and added rows

M05, M12, M13 and M21 left the table because their lines are gone from
`bgl_frame_sync`: that logic moved to `bgl_frame_lock` when the frame sync was
split. Their replacements M47 to M50 were drawn from `bgl_frame_lock` and
`bgl_frame_sync` with the frame sync tests as catching tests.

The catching tests of five rows were changed after they survived, because
the tests named at the draw cannot see their faults:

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
`first_estimate_after_reset`. M33 named `register_access`, which passes on it,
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
M36 and M37 killed and M38 proved equivalent. The two waivers stay with M24
and M25.
