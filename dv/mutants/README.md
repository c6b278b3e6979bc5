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
proved equivalent by `prove_equivalent.py` (eqy) is listed in `proved.tsv`;
the proof is run by hand, not in CI.

The register file, report and interrupt units are tested only at the top
level, whose build takes minutes per mutant, so they are not in the draw.
