# Mutants

The rows of `table.tsv` are deliberate test bugs: one-line faults drawn with `shuf` by
`scripts/mutants.sh draw` and picked from a fixed list of operators. Each is applied to
a copy of the tree, never to the product, and run against the test named in its row by
`scripts/mutants.sh run` (also `make mutants`). A row whose test fails is killed. A
survivor needs a new test or a proof of equivalence, and `waived.txt` may name at most
two survivors, each with its reason. `joined.txt` names the unit tests whose rows run in
CI.
