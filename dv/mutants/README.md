# Mutants

`mutants.tsv` holds deliberate test bugs: one-line RTL faults drawn once by
`draw.py` (lines chosen with `shuf`, half of them control lines, each fault the
first operator of a fixed list that matches the line). They are only ever
applied to a copy of the tree in `build/mutants/`, never to the product.

`run_mutants.py --ci` runs the rows of the units listed in `enabled.txt`
against the test named in the row. A mutant is killed when that test fails. A
mutant that does not build is no kill; its row leaves the table, as does a row
whose line is gone. A survivor needs a new test or a proof of equivalence, and
at most two may be waived in `waivers.tsv`, each with a reason. A survivor
proved equivalent by `prove_equivalent.py` (eqy) is listed in `proved.tsv`.
`make prove` runs every proof listed there and fails when a proof does not
pass or cannot run (a missing tool, row or line). It is not part of `make ci`,
because the M16 proof alone took 20 minutes (25 CPU-minutes) on a loaded
8-core machine.

The register file, report, interrupt and counter units are tested only at the
top level, so their rows name short top-level tests as the catching tests, and
each of their mutants costs a build of the whole block (about a minute on four
threads) on top of its test.

## Removed and added rows

M05, M12, M13 and M21 left the table because their lines are gone from
`bgl_frame_sync`: that logic moved to `bgl_frame_lock` when the frame sync was
split. Their replacements M47 to M50 were drawn from `bgl_frame_lock` and
`bgl_frame_sync` with the frame sync tests as catching tests.

The catching tests of five rows were changed after they survived, because
the tests named at the draw cannot see their faults:

- M35 and M36 name the top-level register tests `status_after_traffic` and
  `write_data_before_address` instead of the reset value and access tests.
- M39 names the diversity-build test `both_clean`, which checks one selection
  report per burst, instead of a single-path report test.
- M48 and M49 (frame lock held at reset) name the frame lock test from reset
  instead of the frame sync tests, which check the lock only at their end.

## Open rows

The top-level rows M33 to M42 were run once on a copy of the working tree.
M33, M34 (`bgl_irq`), M37 (`bgl_regs`), M40 (`bgl_report`) and M41
(`bgl_counter`) were killed. M35 (`bgl_regs_status`) was then killed by
`status_after_traffic`, which clears the gained-lock interrupt while the lock
holds, and M39 (`bgl_report`) by `both_clean`, which checks one selection
report per burst. M42 (`bgl_stats`, one counter instance past the end of the
array) is proved equivalent in `proved.tsv`. These units are in `enabled.txt`.
Two rows stay open and keep their units out of CI:

- M36 (`bgl_regs_axil`, address captured when `awready` alone is high)
  survives `write_data_before_address`, and we expect it to survive every
  test. With `awready` high no address is held, so the extra captures only
  change `write_addr_o` in cycles without `write_fire_o`. Every user of the
  address in the register file is qualified by `write_fire_o`. The proof
  cannot be run on `bgl_regs_axil` alone, where `write_addr_o` is an output,
  and on the whole register file it is as large as the M38 proof.
- M38 (`bgl_regs`, the reduction of the unused protection bits) cannot change
  any output, but it is not proved. An eqy run on the whole register file with
  the sby strategy split it into about 11,000 partitions and was stopped
  unfinished after 25 minutes; a run with the sat strategy was stopped while
  it was still partitioning. `prove_equivalent.py` proves a row on its own
  unit only, so no narrower proof was tried.

Both are survivors, and the two waivers are taken by M24 and M25.
