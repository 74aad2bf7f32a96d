# Mutants

The rows of `table.tsv` are deliberate test bugs: one-line faults drawn with `shuf` by
`scripts/mutants.sh draw` and picked from a fixed list of operators. Each is applied to
a copy of the tree, never to the product, and run against the test named in its row by
`scripts/mutants.sh run` (also `make mutants`). A row whose test fails is killed. A
survivor needs a new test or a proof of equivalence, and `waived.txt` may name at most
two survivors, each with its reason. `joined.txt` names the tests whose rows run. A
selected row whose test it does not name is reported as not joined and fails the run.

`scripts/mutants.sh draw N UNIT` draws from the files of one unit only, its submodules
included (the ECC coders count for `dh_data`), with the same seed and operators. An odd
row goes to a control line, and rows that a unit's data lines cannot give are drawn
from its control lines. `MUTANT_SKIP` is a pattern of files left out of a draw, and
`MUTANT_IDS` limits a run to the listed rows.

A survivor that has a file `m<id>.eqy` here is proved equivalent by eqy in the same
run. The proof compares the mutated copy with the unmutated tree in one job slot, and
the row counts as equivalent only when eqy passes.

A row's test is `unit:name`, `top:name` or `params:config:name`, the last for a test of
a build in `dv/tests/params.txt`. Row 22 runs in the five-port build because Verilator
reads a bit select past the end of a vector at the index modulo a power-of-two width,
where the language gives X. In an eight-port build its wrapped round-robin index
therefore still names the right port, and only a non-power-of-two port count shows the
fault. Row 101 runs in the one-partition build for a like reason. With eight partitions
every value of the three-bit partition field of FLUSH_CMD names a partition, so the
mutated start condition of a flush can only differ where the field names an absent one.
`review_flush_addr_part` starts a flush by address naming partition 7 and expects it to
run.

Row 101 is placed by hand on the flush start condition of `dh_csr`, with the first
operator of the draw's list. The draw takes that line for a data line, and a data line
holding only control operators gives no row.

A row follows its line when the line moves. Where a unit is split or edited above the
line, the row's file and line number are updated and its fault stays as drawn.

Row 58 starts the free-entry search of the snoop queue two steps past the end of the
free vector. The search runs from the top entry down, so the lowest free entry
overwrites any choice made by the two extra steps. Only with no entry free can they
leave a different `alloc_idx`, and then `alloc_valid` is low and `alloc_idx` is not
used. `m58.eqy` proves this with the out-of-range reads tied to 0, which is how an if
on X behaves in simulation.

Row 61 widens the condition of the R start branch of the port's response stage to
`r_take || r_start.valid`. That branch only computes the first beat's data, last flag
and done flag, and every flop that takes them loads only when `r_load` and
`r_start.valid` hold with no line in progress, which is when the original condition
holds too. `m61.eqy` proves this with the R stage's flops and its take and load terms
in one partition.

Rows 74 to 76 are written by hand, one for each outcome that the reference model used to
accept: the bytes of a write still read after a later full-line write of the same port
(row 74 lets a new write skip its wait for an older entry of the same line), a write lost
with a line dropped on GO-Err showing on the line fetched again (row 75 leaves the RAM
unwritten at the fill of an RdOwn, so the way keeps its old bytes), and an atomic that
returns an earlier line instead of the value it read (row 76 keeps an atomic's completion
out of its return slot). Rows 74 and 75 are killed by the directed tests of the two
cases, `model_full_line_after_partial` and `model_dropped_write`. Row 76 survives
`model_atomic_dropped_line`, whose atomics follow a read of the same line, so the stale
slot holds the value the atomic read. It is killed by `random_partitions`, which sees a
wrong returned value, and that test is its row's test.
