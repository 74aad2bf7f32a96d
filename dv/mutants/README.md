# Mutants

The rows of `table.tsv` are deliberate test bugs: one-line faults drawn with `shuf` by
`scripts/mutants.sh draw` and picked from a fixed list of operators. Each is applied to
a copy of the tree, never to the product, and run against the test named in its row by
`scripts/mutants.sh run` (also `make mutants`). A row whose test fails is killed. A
survivor needs a new test or a proof of equivalence, and `waived.txt` may name at most
two survivors, each with its reason. `joined.txt` names the unit tests whose rows run in
CI.

A row's test is `unit:name`, `top:name` or `params:config:name`, the last for a test of
a build in `dv/tests/params.txt`. Row 22 runs in the five-port build because Verilator
reads a bit select past the end of a vector at the index modulo a power-of-two width,
where the language gives X. In an eight-port build its wrapped round-robin index
therefore still names the right port, and only a non-power-of-two port count shows the
fault.

A row follows its line when the line moves. Where a unit is split or edited above the
line, the row's file and line number are updated and its fault stays as drawn.
