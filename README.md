# Dehradun-DCOH

Dehradun-DCOH is a CXL.cache device coherency agent for a Type 1 accelerator, written in
SystemVerilog. It keeps a 128 KiB, 8-way, four-bank MESI cache of host memory for up to
eight AXI5 engine ports, tracks up to 128 host requests, separates up to eight partitions,
and moves one 64-byte line per cycle in each direction on the host channels. The whole
block runs on one clock, aimed at 575 MHz in ASAP7.

The VERSION register reads 0x0100. The block is not yet released, and the items still
open are listed under Known issues.

The behaviour of the block is specified in the Dehradun-DCOH Interface Specification and
its microarchitecture is described in the Dehradun-DCOH Architecture. The Design Review
gives the review findings with the tests of each. The three documents are in `doc/`.

## Block diagram

```
  engines: 2..8 x AXI5 subordinate, 256-bit                     APB4, irq
        |                                                           |
   +----v-----+  line requests  +--------+  config, quotas    +-----v--+
   | dh_port  |---------------->| dh_arb |<-------------------| dh_csr |  counters,
   |  per port|<-- outcomes ----|        |<-- flush ops ------|        |  flush sequencer
   +----^-----+                 +---+----+                    +--------+
        |                           | one op per bank per cycle
        | read data, B         +----v------------------+  search, allocate,  +----------+
        +----------------------| dh_tag  x4 banks      |<-- fill state ----->| dh_mshr  |
        |                      | tags, MESI, PLRU      |                     | trackers,|
        |                      +----+------------------+                     | fill buf |
        |                           |                                        +-+----^---+
        |                      +----v------------------+                 requests|    |GO, data
        +----------------------| dh_data x4 (+dh_amo)  |                       +-v----+-+ +--------+
                               | 2 way groups, SECDED  |                       |dh_d2hreq| |dh_h2drx|
                               +----+------------------+                       +----+----+ +-^----^-+
                                    | victims, snoop data                            |        |    |
   H2D Req --> dh_snp ---------+----v-----+                               D2H Req <--+  H2D Rsp  H2D Data
   D2H Rsp <--                 | dh_evict |--> D2H Data
                               +----------+
```

## Features

- Eight AXI5 subordinate ports (2 to 8 by parameter), each with 256-bit data and up to 32
  line requests in flight. INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 and 16
  beats, narrow and unaligned transfers and any strobe pattern are supported, and the
  responses of one ID return in request order.
- A write line is assembled with its byte mask before it is issued, so a line request
  never waits for the W channel.
- AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare, executed in the cache on a line
  held E or M.
- FIXED bursts, unsupported atomics and an atomic that misses in a partition without ways
  are answered SLVERR. An exclusive read is served as
  a normal read and an exclusive write is dropped, both with OKAY.
- Four bank pipelines, each with a lookup lane and a fill lane, holding 128 KiB (32 to
  256 KiB) in 8 ways with MESI state and tree PLRU replacement within each partition's
  ways.
- Data stored in two way groups per bank and coded SECDED (72,64). A single-bit error is
  corrected, and a double-bit error is counted and logged and fails the engine access with
  SLVERR.
- 128 trackers (32 to 128) for host requests, with GO and data paired by index in either
  order. Non-cacheable results (RdCurr, GO-I, GO-Err) are delivered once and never cached.
- A cacheable read filled while its port holds no return-slot credit for it keeps its
  line until it is presented again and served, so no other miss takes the line first.
  Each tag row holds a kept bit per way, and each tag entry the allocating port. A line
  kept for a port whose R channel has been held for 1,024 cycles is an ordinary victim.
  When every allowed way of a set is pending or kept, an allocating write goes out
  without allocation, and a port's oldest read (as RdCurr) or oldest atomic passes the
  set if a kept line's port still waits for its own oldest data.
- Secondary misses merge into a live tracker, at most one request per port. Reads merge
  into RdShared, RdAny, RdOwn and RdOwnNoData trackers, and writes and atomics into RdOwn
  and RdOwnNoData trackers.
- A write whose RdOwn or RdOwnNoData is answered GO-I is sent again on the same tracker,
  as WrInv with its byte mask or as ItoMWr for a full line.
- D2H requests RdCurr, RdShared, RdOwn, RdAny, RdOwnNoData, ItoMWr, WrCur, WrInv,
  CLFlush, CleanEvict, DirtyEvict and CacheFlushed.
- Snoops SnpData, SnpInv and SnpCur through a 16-entry snoop queue, answered as prior
  state, final state and forwarded-data flag. A snoop keeps its H2D Req credit until its
  response and forwarded data have left, so withheld D2H Data credits stop snoop issue
  and no snoop data is lost.
- 16 eviction entries and 32 write-pull slots. WritePull and GO_WritePull are taken in
  either order with GO, and pull data that a snoop has already forwarded carries the stale
  flag.
- After a reset, D2H credits count from the block's first H2D credit return, which the
  link can see.
- Eight partitions (1 to 8) with way masks, tracker reserves and pool caps, eviction and
  pull reservations, read and write opcode policies (`read_any`, `write_cur`), and
  counters of hits, misses, snoops, evictions and tracker-full cycles for each partition.
- Weighted round-robin of each bank's lookups between the ports, in which every lookup is
  charged to the port it serves. A partition short of tracker credits shares them between
  its waiting ports by weight.
- APB4 registers, described by the C header `sw/dh_regs.h`, with a level interrupt and the
  logs and counters of data errors, host protocol errors and dirty lines dropped on
  GO-Err.
- Flush by address, by partition and flush-all. A flush by address holds its line from
  the engines from the command until its CLFlush has its GO, so no CLFlush leaves while
  the block holds the line.

## Build and test

The tools are Verilator 5.052, slang, Verible, Yosys with slang, SymbiYosys with Yices
and eqy, ccache (optional, used when found), for `make model` the rumur package
(`apt-get install rumur`), and for `make netlist-sim` Icarus Verilog 13 with the ASAP7
cell models of the OpenROAD flow. The test command is

```
.ci/run
```

which runs `make lint`, `make elab`, `make formal`, `make test` and `make mutants` and
closes with a line `N passed, N failed`. The targets are listed in the table below.

Every build, simulation and proof of `.ci/run` holds one slot of a single job limit
(`JOBS`, by default the number of cores), which is a GNU make jobserver set up once in
`scripts/jobserver.sh` and shared with the C++ compiles of the Verilator builds. The
default, reduced and wide testbenches build at once, and each build's tests start as
soon as it is ready. Lint, elab and the proofs run beside them. The mutants follow and
take their unmutated objects from ccache, so a copy recompiles only the files its fault
changed, and a mutant's test stops at its first failing seed. At most `JOBS` + 2 copies exist at
once (`MUTANT_COPIES`), and a copy's objects are deleted as soon as its verdict is read,
because a CI machine's disk once filled with every copy built together.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Werror` on the default build with its bound checkers, and the Verible layout of every `.sv` and `.svh` file under `rtl/` and `dv/` against the flags of `verible-format.flags` |
| `make format` | formats those files with the same flags (`scripts/format.sh`, which formats the class-body fragments `dv/tests/tests_*.svh` inside a wrapper class) |
| `make elab` | Yosys reads the whole design with slang, finds no latch, loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/`, every top-level test in `dv/tests/list.txt`, and the reduced and wide builds of `dv/tests/params.txt` |
| `make unit UNIT=name` | one unit test |
| `make top TEST=name` | one top-level test |
| `make formal` | the SymbiYosys proofs of `dv/formal/`; any result but a proof fails, except a counterexample to a proof listed in `dv/tests/known_fail.txt` |
| `make coverage` | line, branch and functional coverage of the full test list in the three builds, per unit (outside CI) |
| `make model` | the rumur message, bank pipeline and read fill models in `dv/model/` (outside CI) |
| `make synth` | Yosys synthesis of every unit at full default size on its own, with cells, flops and macros per unit and a netlist for the flow (outside CI); `SYNTH_UNITS=dh_top` takes the whole design with one row per unit instance |
| `make unit-timing UNIT=name` | one unit through the OpenROAD flow to floorplan with timing repair, with its worst paths; `NETLIST=1` hands the flow the netlist of `make synth` for that unit, and `NETLIST=top` the netlist of its first instance in the whole-design synthesis (outside CI) |
| `make top-timing` | OpenSTA on the whole-design netlist of `make synth SYNTH_UNITS=dh_top` at the slow corner, with the worst slack, the violating endpoints and the worst path between every pair of unit instances (outside CI) |
| `make pnr UNIT=name` | one unit through detailed route, with `NETLIST` as above, closing with area, utilization, setup slack at the slow corner, hold slack at the fast corner and the DRC count (outside CI) |
| `make netlist-sim` | the whole-design netlist of `make synth SYNTH_UNITS=dh_top` from X in Icarus with the ASAP7 cell models (reset, an APB read and an AXI miss and hit), and `smoke_rdshared` of the class-based testbench on the same netlist in Verilator; `DH_SYNTH_PARAMS` must be those of the synthesis (outside CI) |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree |

`scripts/sweep.sh [config:]test first last` builds a test's simulator once and runs a
range of seeds, two at a time (`SWEEP_JOBS`), failing on any failing or timed-out seed.

A test or proof listed in `dv/tests/known_fail.txt` runs as usual, and its failure is
reported but does not fail the run. Every such entry is in the known-issues list below.

## Measured results

Each figure in the table below was read from the log of the top-level test named in its
last column, as run by `make test` within one `.ci/run` of the present design, in the
default build with seed 1 unless the row names other seeds (`make top TEST=<test>` runs
the same test alone). Each target is the figure of the requirements or of the
specification.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Idle read hit, AR handshake to first R beat | at most 10 cycles | 10 cycles | `hit_latency` |
| Tracker loop with a 144-cycle host | at most 154 cycles | 154 cycles | `tracker_loop` |
| A1: H2D data lines per cycle, eight ports streaming reads | at least 0.8 | 0.804 | `a1_stream` |
| A2: worst snoop answer with trackers full | at most 40 cycles | seeds 1, 4, 7, 13, 27, 88, 103, 123, 149, 174, 195, 225 and 309: 27, 30, 29, 27, 25, 28, 31, 27, 29, 25, 25, 30 and 29 cycles | `a2_snoop_latency` |
| Snoop answer while a partition's quota is exhausted | at most 40 cycles | 29 cycles | `quota_snoops` |
| Snoop parked on a write tracker in the cycle of its wake, R and B held | at most 40 cycles | seeds 1 and 2: 26 cycles | `snoop_park_after_wake` |
| Snoop of a line with interlocked partial write hits of several ports | at most 40 cycles | seeds 1, 2, 14, 15, 20, 1008 and 2029: 28, 29, 29, 30, 31, 32 and 28 cycles | `contention_snoops` |
| Snoop 0 to 6 cycles after the GO of a read, partial-write or atomic tracker with merged reads, R ready and held | at most 40 cycles | seeds 1 and 2: 24 cycles | `snoop_park_wake` |
| Snoop of a crowded set of writes with B held for 10 to 1500 cycles | at most 40 cycles | seeds 1 to 3: 28, 27 and 29 cycles | `fill_set_b_held` |
| Snoop parked on 16 trackers with data held, answer after data and write | at most 40 cycles | 9 cycles (31 after the data alone) | `snoop_data_parked` |
| Snoop answer beside partial writes of both way groups at about one per cycle | at most 40 cycles | 13 cycles | `starve_snoop_partial` |
| Snoop of a line that port 0 writes back to back beside partial writes of both way groups | at most 40 cycles | seeds 1 and 2: 12 cycles | `starve_snoop_written` |
| Freed tracker taken by a waiting read, all 128 trackers held, one freed every 400 cycles | at most 100 cycles from the GO | seeds 1 and 2: 54 and 61 cycles | `free_starved_keep` |
| Flush by address beside the same writes | no bound stated for a whole flush (each flush step is bounded) | 152 and 185 cycles (seeds 1 and 2) | `starve_flush_partial` |
| A3: partition B p99 hit latency and bandwidth beside partition A, B with a tracker reserve of 8 | within 10% | p99 31 cycles alone and 33 beside A (6.5%), bandwidth loss 1.12% | `a3_isolation` |
| A4: worst port deviation from its weighted share, four phases of 200,000 cycles | within 5% | 0.14% (misses at 4:2:1:1), at most 0.01% in the other three phases | `a4_fairness` |
| Credit takes per port at 4:2:1:1 with the partition short of credits | within 5% | 0.00% | `credit_order` |
| Completions per port against its weight share, partition short of credits by cap or by the shared pool, 2 to 8 ports, weights rewritten under traffic, R held | within 5% | seeds 1 to 6: 0.10%, 0.16%, 0.32%, 0.39%, 0.35% and 0.00% | `credit_share_weights` |
| Completions per port against its weight share, two ports each keeping 32 distinct-line reads open in a partition of 32 trackers, 200,000 cycles (reduced build) | within 5% | seed 7 at 3:1: 0.97%; seed 2 at 1:1 with pool cap 48: 0.14% | `credit_refund_share` |
| Write-backs per cycle, 144-cycle host | at most 0.11 (ceiling of 16 eviction entries) | 0.100 (0.100 in the reduced build, seeds 1 to 3, measured on an earlier form of the design) | `writeback_rate` |
| Write pulls per cycle, 144-cycle host | at most 0.22 (ceiling of 32 pull slots) | 0.2055 (0.1956 in the reduced build), seeds 1 to 4, 8,000 cycles after 2,000 of warm-up | `pull_rate` |
| Eviction request, credited cycles without a send after its allocation | at most 4 | 1 cycle | `bound_evict_request` |
| Write held by the same-line interlock, AW to B in the `deficit_reload` set-up (weights 4, 4 and six of 1) | at most 288 cycles (16 + W x (18 N + T + 2) at W = 8, N = 1, T = 14) | seed 1: p99 140, worst 147 cycles (4,099 writes) | `bound_interlock` |
| The same bound at several writer counts, weights, W and N | 16 + W x (18 N + T + 2), T the sum of the port weights (a weight of 0 counted as 1) | seeds 1 to 8: 112 of 160, 237 of 560, 155 of 312, 151 of 328, 35 of 92, 151 of 288, 220 of 384 and 50 of 86 cycles | `bound_interlock_ports` |
| Merged request sent back to its port, times for one request | no bound stated (each return must have a stated cause) | at most 5 (263 returns in 60 rounds, each with its cause) | `bound_merge_backs` |
| Peak memory of the largest simulation (`a4_fairness`) | at most 2 GB | 389 MB, as Verilator reports it | `a4_fairness` |

The reduced build does not list `writeback_rate` and `pull_rate` in `dv/tests/params.txt`,
so their reduced-build figures were read from its simulator, built by
`scripts/run_tests.sh params small` and run with `+TEST=<test> +SEED=<n>`.

`make test` runs 448 simulations: the 21 unit tests of `dv/unit/`, the 325 top-level runs
of `dv/tests/list.txt` in the default build (179 tests, some of them with several seeds),
81 runs in a reduced build (2 ports, 32 trackers, 32 KiB, 1 partition), whose RAM
wrappers take their ASAP7 macro tiling (`DH_ASAP7_MACROS`) with the macro models of
`dv/unit/ram/asap7`, and 21 in a wide build (5 ports, 96 trackers, 256 KiB, 3
partitions). In the `.ci/run` of the present design 434 passed and the 14 listed known failures
failed as listed (see Known issues). The reference model checks every read
value, every beat of every burst (wrapped beats included, each byte counted against the
burst's size), every D2H message and every snoop answer, and the bound checkers hold the
AXI, APB and host-channel handshakes and credits and the proved properties below. Data
errors are injected at the top level by flipping stored bits of the data RAM model from
the testbench, in the default and wide builds. The host model returns D2H credits from the block's first H2D credit return
after each reset, the earliest cycle the specification allows, and the host checker flags
a credit returned before it. `make lint` is clean, and `make elab` finds no latch, loop,
undriven or multiply driven net and gives no warning.

### Proofs

`make formal` proves the properties below with SymbiYosys. Each proof is complete
(k-induction or the PDR engine), at the sizes given, and each property is also a
concurrent assertion in the unit's bound checker, which the unit and top-level tests
run.

| Proof | Sizes | Properties | Result |
| --- | --- | --- | --- |
| `dh_fifo` | depth 3 and 4, width 3 | no write when full, no read when empty, order kept, count in range | proved (PDR) |
| `dh_mshr_freelist` | 4 trackers | no index handed out twice, every freed index returns, free count matches the free vector, partition reserve and pool cap held, a bank starved only while the request that starved it finds no offer, an idle bank holding an index while the ring is empty and another bank is refused hands it back within 34 cycles | proved (k-induction, depth 1) |
| `dh_d2hreq` | 4 banks and the eviction buffer, 64 credits | no send without a credit, counters never above their maximum or wrapping, a waiting source granted before 5 sends to others | proved (PDR) |
| `dh_arb_req` | 3-bit entry | no request lost or duplicated in the three-entry stage, a replay refused only behind an entry that needs no credit | proved (PDR) |
| `dh_arb_bank` with `dh_arb_wrr` | 3 ports | a grant only to a requester, at most one grant per bank per cycle, an owed kept write ahead of every port pick but an urgent replay, a ready port with deficit picked within NumPorts cycles without a snoop, urgent replay or owed kept write pick or a snoop in its first cycle, nothing but the snoop picked in a snoop's first cycle, a snoop clear of the interlock picked within 6 cycles, a flush op within 6 cycles without a snoop, fill or owed port, deficit within -256 to 255 | proved (PDR) |
| `dh_ecc` | 64-bit data, any error positions | every single-bit error corrected, every double-bit error flagged | proved (PDR) |
| `dh_arb_credit` | 2 ports, 2 partitions, 8 trackers | credits a partition holds never above its reserve plus pool cap, every port's credit deficit within -256 to 515 | proved (k-induction, depth 3) |
| `dh_arb_credit_wide` | 6 ports, 2 partitions, 8 trackers | as above, with more ports in a partition than banks | proved (k-induction, depth 8) |
| `dh_arb_credit_pool` | 2 ports, 2 partitions, 4 trackers | credits held beyond their reserves by all partitions together never above the trackers less every reserve | proved (k-induction, depth 5) |

The wide credit proof covers a partition with more ports than banks, in which the
credit unit must drop a kept permit in any cycle that finds its partition or the pool
short of the permits outstanding. The pool-wide proof fails its induction step at depth
4 without a counterexample and holds at depth 5. With the second half of the pool sum
removed from the credit unit, a bounded run finds a counterexample at step 9, so the
property is not vacuous. A six-port form of it was undecided after ten minutes and is
not part of `make formal`.

### Coverage

`make coverage` builds the three testbenches with Verilator line, branch and
functional coverage (bound checkers and testbench left out of code coverage), runs the
test list in each, merges the results with `verilator_coverage`, and prints coverage
per unit and every functional bin. Lines that no legal build can reach are excluded in
`dv/coverage/exclude.txt`, each with its reason. A run listed in
`dv/tests/known_fail.txt` is reported as a known failure and does not fail the target.
Such a run ends in `$fatal` before Verilator writes its coverage database, so it adds
nothing to the figures.

`make coverage` was not run again after the fixes of the review rows DR-24 to DR-39 and
T4, so the figures below describe the RTL before them. They were measured by `JOBS=3 make
coverage` on that RTL, on an eight-core machine shared with a whole-design synthesis. The
test list then lacked `starve_snoop_partial`, `starve_flush_partial`, `access_no_ways`,
`atomic_no_ways`, the cycle-by-cycle ready checks of `ready_after_pair` and every test
added since. Of the 178 runs (137 in the default build, 31 in the reduced build and ten in
the wide build), 174 passed and four were the known failures `ready_after_pair`,
`port_pair_order`, `review_second_pull_trk` and `flush_addr_refetch`. The target took 34
min 48 s from an empty build folder, and 10 min 10 s with the same figures when the three
testbenches were already built. Every unit reaches 90% or more on both lines and branches.
`make coverage` stays outside CI, because a run from an empty build folder takes over half
an hour.

The table gives the lines and branches reached in each unit.

| Unit | Lines | Branches |
| --- | --- | --- |
| `dh_port` | 732 of 741 (98.8%) | 294 of 302 (97.4%) |
| `dh_arb` | 343 of 343 (100%) | 101 of 103 (98.1%) |
| `dh_tag` | 462 of 477 (96.9%) | 167 of 176 (94.9%) |
| `dh_data` | 138 of 138 (100%) | 49 of 49 (100%) |
| `dh_mshr` | 927 of 927 (100%) | 244 of 244 (100%) |
| `dh_d2hreq` | 35 of 35 (100%) | 12 of 12 (100%) |
| `dh_h2drx` | 142 of 142 (100%) | 51 of 53 (96.2%) |
| `dh_snp` | 164 of 166 (98.8%) | 50 of 51 (98.0%) |
| `dh_evict` | 653 of 655 (99.7%) | 212 of 214 (99.1%) |
| `dh_amo` | 113 of 113 (100%) | 52 of 52 (100%) |
| `dh_csr` | 457 of 459 (99.6%) | 200 of 203 (98.5%) |

The covergroups of `dv/tb/tb_cover.svh` are sampled in the testbench. They hold 210
bins: every D2H request opcode, each H2D message against the tracker's state, GO before
and after data for each read opcode, each snoop type against each line state and
pending tracker or eviction entry, each atomic against E, M and a miss, single and
double errors on every data path, the three flush kinds, each partition's counters, an
AR and an AW of one port accepted in the same cycle (the larger burst below and at
half the port's room or more, a ready low in the next cycle, both ready again in the
cycle after), one named point for each corner case of the requirements (a partition at
its quota while snoops arrive among them) and one for each review finding.
`scripts/coverage_report.py` prints every bin and fails on a zero one. All 210 were hit.

### Mutants

`make mutants` applies each row of `dv/mutants/table.tsv` (deliberate test bugs, one-line
faults on copies of the tree, most drawn by `scripts/mutants.sh`) and runs its test. The
table holds 132 rows. In the `.ci/run` of the present design (see CI time) 128 rows were
killed, among them rows 103 and 122 by the tests named below. Rows 2 and 30 are waived, each with a reason in
`dv/mutants/waived.txt` that holds for every input, and rows 58 and 61 were proved
equivalent by eqy (`dv/mutants/m58.eqy` and `m61.eqy`, run in the same stage). A copy
that does not build is built again alone after the others, because copies built side
by side can run short of memory or disk, and a second failure counts as a failed stage
with the last lines of its build logs printed. No new copy starts while the build
folder has less than 4 GB free and another copy is running.

Rows 96 and 99 left the table with their lines, and so did rows 9 and 71 to 73, whose
lines of the tracker search went with the reduce at T2, and row 80, whose room compare
of the port went with the registered line count. Rows 102 to 122 are written by hand on
the fixes of the review rows DR-24 to DR-39 and T4, and rows 123 to 146 on the registered
unit boundaries and the urgent replay. Each was run alone with `MUTANT_IDS`
(`scripts/mutants.sh run`) against its test before the joined run. Rows on lines that
the changes moved follow their lines. Row 145 first ran against the port unit test,
which does not reach the case, and survived an earlier `.ci/run`. It now runs
against `random_mixed`, whose first seed takes the reserve slot under the fault and is
stopped by the `a_slot_reserve` assertion in cycle 1015. Row 122 ran against
`merge_writes` until the fill answer and the early tracker release changed when banks
starve, after which none of that test's seeds 1 to 12 reached the case and the row
survived one `.ci/run`. `snoop_data_parked` then killed it with the `a_spill_progress`
assertion of the free list checker until the registered snoop compares moved its
timing. It now runs against `free_starved_keep`, whose seed 1 is stopped under the fault
by `a_spill_progress` in cycle 892, 236 cycles after the first freed tracker.

Row 103 survived `starve_snoop_partial` and the `arb_snoop_line` unit test, whose snoops
reach the bank clear of the interlock. In its first cycle a snoop is picked or the bank
picks nothing, and that idle cycle lets the data-port reservations lapse. Its test
`starve_snoop_written` snoops a line that port 0 writes back to back beside the streams
of both way groups, so a snoop can reach the bank while a write to its line is in flight
and become clear of the interlock while the reservations are still renewed in every
cycle. Under the fault the `a_snoop_within` assertion of `dh_arb_bank_chk` stops seed 1
at its tenth snoop in cycle 7888, and seeds 2 and 3 at their first and second snoops.

| Rows | Unit | Logic | Test |
| --- | --- | --- | --- |
| 102 | `dh_arb` | opening of the request stage's third entry | `unit:arb_permit` |
| 103, 104 | `dh_arb` | lookup hold for a waiting snoop and flush op | `starve_snoop_written`, `starve_flush_partial` |
| 105 | `dh_csr` | start of the line hold of a flush by address | `unit:csr` |
| 106 | `dh_tag` | compare of an access with the held line | `flush_addr_refetch` |
| 107 | `dh_tag` | refusal of a CLFlush while its line is valid | `unit:pipe` |
| 108 | `dh_tag` | SLVERR for an atomic without ways | `atomic_no_ways` |
| 109, 111 | `dh_mshr` | release of a parked read at F2, drop of a stale fill entry | `unit:mshr` |
| 110 | `dh_mshr` | skip bit cleared by a new fill entry | `unit:mshr_parked_reuse` |
| 112 | `dh_mshr` | partition of a returned replay credit | `unit:mshr` |
| 113 to 115 | `dh_h2drx` | second pull of a tracker, pull after the GO of a clean entry | `review_second_pull_trk`, `unit:h2drx` |
| 116 | `dh_mshr` | pull record of a tracker | `review_second_pull_trk_late` |
| 117 | `dh_evict` | dirty bit of the entry status | `evict_each` |
| 118 | `dh_port` | park wait counter | `unit:port` |
| 119, 120 | `dh_port` | line count released at B, last R beat flag | `unit:port_review` |
| 121 | `dh_port` | count mask of the held line requests | `unit:port` |
| 122 | `dh_mshr` | offers kept at a starved bank | `free_starved_keep` |
| 123, 124 | `dh_tag` | offer candidate choice, eviction bypass of the op one ahead | `unit:pipe` |
| 125 to 127 | `dh_evict` | GO patch of the T1 search, candidate take, hold of an entry named by a T3 snoop record | `unit:evict` |
| 128, 129, 131 to 133 | `dh_mshr` | allocation compare at T1, release gate at T2, request queue head, merged flag with the T3 merge, GO patch | `unit:mshr` |
| 130 | `dh_mshr` | refill of a free-list slot on a T3 take | `unit:mshr_release_depth` |
| 134 | `dh_port` | line fit of the split count | `unit:port_review` |
| 135 to 140 | `dh_port` | carry sum, count wrap-back, count line mode, burst mode of the count, same-line compare, alignment mask | `unit:port` |
| 141, 144 | `dh_port` | reserve credit use, primary read record | `unit:port` |
| 145 | `dh_port` | slots left to the pick by a general credit | `random_mixed` |
| 142, 143 | `dh_mshr` | reserve credit match, recall of a general credit | `unit:mshr` |
| 146 | `dh_arb` | pick of an urgent replay | `unit:pipe` |

Rows 74 to 76 are written by hand, one for each outcome that the reference model used to
accept and no longer does: a later full-line write that does not hide an earlier write
of the same port (killed by `model_full_line_after_partial`), a write lost with a
dropped line that shows on the line fetched again (killed by `model_dropped_write`), and
an atomic that returns an older line instead of the value it read (killed by
`random_partitions`). Row 101 runs against `review_flush_addr_part` in the
one-partition build, because with eight partitions every value of the partition field
names a partition. Every unit has at least four rows, as listed below.

| Unit | Rows |
| --- | --- |
| `dh_port` | 36 |
| `dh_arb` | 8 |
| `dh_tag` | 12 |
| `dh_data` | 4 |
| `dh_mshr` | 27 |
| `dh_d2hreq` | 4 |
| `dh_h2drx` | 9 |
| `dh_snp` | 4 |
| `dh_evict` | 8 |
| `dh_amo` | 6 |
| `dh_csr` | 14 |

### Models

`make model` runs the rumur models of `dv/model/` (three threads each, the
counterexample runs on one). The figures below are from one run on a machine shared with
other builds. The message and pipeline models were not changed for the third request
stage entry, the lookup hold for a waiting snoop or flush op and the line hold of a flush
by address. The fill model checks the fill of a read against the port's return slots.

| Run | Scope | States | Time | Result |
| --- | --- | --- | --- | --- |
| `msg_line` | host, two trackers and a host cache on one line, with liveness | 23,316 | 0 s | no error |
| `msg_set` | two lines in one way, bounded at depth 19 | 3,709,030 | 45 s | no error |
| `pipe` | one bank with the request stage, credits and T2 merges, two requests on port 0 and one on port 1, one snoop | 1,397,122 | 89 s | no error |
| `pipe_stage` | two entries per port, one credit | 82,501 | 9 s | no error |
| `pipe_fail` | as `pipe` without the snoop, one GO-I or GO-Err | 364,966 | 17 s | no error |
| `pipe_fail_snoop` | one request per port, one snoop, one GO-I or GO-Err | 425,367 | 28 s | no error |
| `fill` | one way, two return slots per port, three reads on port 0 (one in another set), two reads and a write on port 1, one snoop, with liveness | 136,933 | 22 s | no error |
| `fill_three` | as `fill` with three reads on port 1 | 423,655 | 82 s | no error |
| `fill_ways` | as `fill` with two ways | 1,268,113 | 161 s | no error |
| `fill_set` | as `fill` with all of port 0's reads in the set | 264,260 | 31 s | no error |
| `fill_kept` | the line kept for a read whose tracker is freed at its fill | 28,523 | 1.7 s | deadlock after 10 events, as required |
| `fill_free` | the line of such a read not kept | 771 | 0.05 s | kept line taken after 4 events, as required |
| `fill_shared` | the shared form: line kept without the tracker and served to reads that hit it, RdCurr for the oldest read that finds every way pending or its line kept in I, three reads on one line | 73,930 | 40 s | no error |
| `fill_shared_three`, `_ways`, `_set`, `_four`, `_four_set`, `_snoops`, `_slots`, `_write`, `_apart` | the shared form with three reads on port 1, two ways, every read in the set, four reads on port 0, two snoops, three slots per port, the write on the shared line, a line per request | 96,880 to 704,343 | 26 to 201 s | no error |
| `fill_shared_park` | the shared form without the RdCurr past a line kept in I | 28,521 | 4 s | deadlock after 10 events, as required |
| `fill_shared_wake` | the shared form without the wake of a parked read that becomes its port's oldest | 228,881 | 35 s | deadlock after 16 events, as required |

The fill model holds two designs of a read without a usable credit at its fill: the
held form keeps its tracker and line until its replay or its back, and the shared form
keeps only the line, for the read and for other reads that hit it. The block works in
neither way (see Known issues), so the model checks candidate designs, not the RTL. A run
that explores no state fails. The
state count of `msg_set` differs from run to run by a few percent, because the bounded
search runs on three threads. Each of the pipeline model's rules P1 to P10 was removed
once from the pipeline model, on a copy, and each removal gives a counterexample (the
architecture's table of the rules lists the forms used, from 657 to 40,184 states). On a
heavily loaded machine `pipe` can pass its state search and still not finish its
liveness check within the five-minute limit.

### Timing

Each unit is timed at the slow corner against the 1739 ps period by the OpenROAD flow to
floorplan with timing repair (`make unit-timing UNIT=<unit> NETLIST=1`, the netlist of
`make synth` for that unit alone). The constraints of `syn/constraint.sdc` give every
input and output 30% of the period as maximum delay and 0 as minimum delay, so each unit
closes hold on its own inputs against a driver that can change at the clock edge. The
reset of each unit comes from its own reset stage flop in `dh_top`, fed by the
synchronizer, and its release is timed into every flop of the unit with recovery and
removal checks. Only the asynchronous `rst_n` input of `dh_top` is cut.

The table lists the units timed after their last change and after the present
constraints. Hold and removal at floorplan are before the hold repair of clock tree
synthesis, so they are not sign-off figures. Every run shared the machine with test
builds.

| Unit | Worst setup slack | Worst recovery slack | Target |
| --- | --- | --- | --- |
| `dh_data` | -89.8 ps (10 endpoints) | +1233.1 ps | `make unit-timing UNIT=dh_data NETLIST=1` |
| `dh_h2drx` (128 trackers) | +555.2 ps | +1229.8 ps | `make unit-timing UNIT=dh_h2drx NETLIST=1` |
| `dh_csr` | +386.6 ps | +1229.8 ps | `make unit-timing UNIT=dh_csr NETLIST=1` |
| `dh_snp` | +301.0 ps | +1229.8 ps | `make unit-timing UNIT=dh_snp NETLIST=1` |
| `dh_d2hreq` | +151.2 ps | +1233.1 ps | `make unit-timing UNIT=dh_d2hreq NETLIST=1` |
| `dh_evict` | -621.5 ps (160 endpoints) | +1229.8 ps | `make unit-timing UNIT=dh_evict NETLIST=1` |
| `dh_mshr` (128 trackers) | -179.4 ps (1,085 endpoints) | +1229.8 ps | `make unit-timing UNIT=dh_mshr NETLIST=1` |
| `dh_tag` | -30.1 ps (123 endpoints) | +1233.1 ps | `make unit-timing UNIT=dh_tag NETLIST=1` |
| `dh_port` (one port) | -189.6 ps (9 endpoints) | +1229.8 ps | `make unit-timing UNIT=dh_port NETLIST=1` |
| `dh_arb` | +1.0 ps | +1229.8 ps | `make unit-timing UNIT=dh_arb NETLIST=1` |

The worst path of `dh_mshr` starts at its `tag_mshr_alloc_t3` input and ends at a flop
inside the unit. Its run before the kept line and the lapse of a starved bank's keep
gave -282.6 ps on 181 endpoints from the same start point, and the one before that
-190.4 ps. The causes of the differences were not traced. The
T2 decision of `dh_tag` plans its data op as if the offers that the op takes were
there, and the headroom of those offers then selects between that op and the default
op, so no offer input passes a branch of the decision. Its worst paths run from the
`evict_tag_offer`, `mshr_tag_lookup_t2` and `mshr_tag_offer` inputs to the
`tag_data_op_t2` outputs (-30.1, -21.3 and -19.1 ps), which the architecture allows 75%
of the period where the unit run gives 70%. The worst path of `dh_data` runs from flop to
flop inside the unit. `dh_arb` compares the snoop parks of T3 with its request stages
from a registered copy, and a pick or swap in a request stage moves only the selects of
the slots that hold the entries, so the wide entries load only with an accept. The run
before these two changes gave -186.8 ps on 19,231 endpoints, with the worst paths at the
`tag_outcome_t3` input. The worst path of `dh_arb` now runs from its `csr_arb_port_weight`
input through the reload compare and the charge of a port's credit deficit, and the next
from its `snp_arb_op` input to `arb_snp_ready` (+3 ps). `dh_port` compares the snoop parks
of T3 with its entries from a registered
copy (-436.8 ps before, -225.7 ps before its report of the oldest owed line), and its
worst paths now run from a flop inside the unit to the registered free-slot counts and
indices of `dh_port_slot`.
`dh_amo` closes setup after
detailed route with the present constraints (see Layout).

`make top-timing` times the whole-design netlist of `make synth SYNTH_UNITS=dh_top` with
OpenSTA: setup at the slow corner, hold at the fast corner, the worst path of each pair
of unit instances in both, and the recovery and removal of each unit's reset release. It
leaves out placement, wire parasitics and the clock tree, so it checks hold across the
unit boundaries with ideal clocks only. The whole design has not been synthesized on the
present RTL, so no `make top-timing` figure of it is given.

### Layout

`make pnr UNIT=<unit>` takes one unit through detailed route with the same flow setup and
constraints, and `syn/pnr_summary.py` reads its reports. The block is laid out unit by
unit, because about 60,000 ASAP7 cells already take 18 GB of the machines' 24 GB, and
`dh_port`, `dh_arb`, `dh_tag`, `dh_data` and `dh_mshr` (90,000 to 350,000 cells each)
are beyond that. The table gives the units routed with the present constraints and
logic, each with `make pnr UNIT=<unit> NETLIST=1` on a machine shared with test builds.
Setup and recovery are at the slow corner, hold and removal at the fast corner.

| Unit | Cell area | Die area | Utilization | Setup | Hold | Recovery | Removal | DRC errors | Run time, peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `dh_d2hreq` | 189.1 um² | 557.4 um² | 41.2% | +68.8 ps | +6.3 ps | +1166.0 ps | +6.3 ps | 0 | about 20 min, 1.8 GB |
| `dh_h2drx` | 834.2 um² | 6,506.7 um² | 13.5% | +244.6 ps | +1.8 ps | +963.8 ps | +1.8 ps | 0 | about 48 min, 5.1 GB |
| `dh_snp` | 2,701.8 um² | 7,807.1 um² | 36.4% | -27.1 ps (20 endpoints) | +0.5 ps | +739.6 ps | +0.5 ps | 0 | about 77 min, 7.7 GB |
| `dh_csr` | 3,877.9 um² | 10,495.2 um² | 38.6% | +60.7 ps | +0.7 ps | +620.5 ps | +10.7 ps | 0 | about 93 min, 9.6 GB |
| `dh_amo` | 1,195.6 um² | 3,493.6 um² | 36.8% | +61.1 ps | +8.9 ps | +1039.2 ps | +8.9 ps | 0 | about 71 min, 4.6 GB |

`dh_h2drx` is placed at low utilization because its pins do not fit the edge of a
denser core. `dh_snp` closes setup at floorplan (+301.0 ps) but misses it by 27.1 ps after
detailed route. `dh_amo` repairs hold at clock tree synthesis with a margin of 10 ps,
which `syn/unit.mk` sets, because its run with the default margin missed hold and
removal at the fast corner by 2.8 ps after detailed route. Its figures are from `make
pnr UNIT=dh_amo NETLIST=1 SYNTH_UNITS=dh_amo HOLD_SLACK_MARGIN=10`. `dh_evict` could
not be routed in two attempts on its earlier logic (hold repair at its register-file
macros hit its buffer limit, then global routing overflowed).

### Synthesis

`make synth SYNTH_UNITS=dh_top` (`syn/synth_top.sh`) elaborates the whole design once,
splits it into one part per unit instance and the glue of `dh_top`, maps `SYNTH_JOBS`
parts at once with the speed recipe and fanout buffering of `syn/synth.tcl`, and joins
them into one netlist with a hierarchy report. `DH_SYNTH_PARAMS` selects a reduced
build. `make synth` with a unit name synthesizes that unit alone at its default size.
The last whole-design synthesis of the default build, on the logic before the mends
above, gave 1,798,113 cells, 173,295 flops and 176 SRAM macros in 1 h 2 min with two
parts at once.

The reduced build (two ports, 32 trackers, 32 KiB, one partition) was synthesized whole
for `make netlist-sim` on the logic before the reset stages and the mends of the credit
order, the GO state of RdOwnNoData and the pull after GO-Err, with `make synth SYNTH_UNITS=dh_top
SYNTH_JOBS=3 DH_SYNTH_PARAMS="-GNumPorts=2 -GNumTrackers=32 -GCapacityKib=32
-GNumPartitions=1"`. It took 52 min 43 s (split 111 s, mapping 2,880 s, join 172 s) on
the shared machine, with a peak of 4.0 GB in one Yosys process, and gives 761,548 cells,
92,727 flops and 110 macros, with 168,253 um² of area.

### Gate-level simulation

`make netlist-sim` (`scripts/netlist_sim.sh`) simulates the whole-design netlist of `make
synth SYNTH_UNITS=dh_top` twice. `DH_SYNTH_PARAMS` must be those of the synthesis.

In Icarus Verilog the netlist runs with the ASAP7 cell models of the flow (`*RVT*.v` and
`empty.v` in `platforms/asap7/verilog/stdcell`) and the macro models of
`dv/unit/ram/asap7`, so every flop and RAM word starts as X. The testbench
`dv/gate/tb_gate.sv` clocks three cycles with `rst_n` high, asserts it asynchronously
for ten cycles, and from the assertion on checks in every cycle that each output of the
reset table of the Interface Specification (section Clock and reset) is 0 or 1, and 0
while `rst_n` is low, and that every payload is known while its valid is high. It fails
when no control output was unknown before the reset, because the run would then not
have started from X. It reads VERSION in the cycle of the release (0x0100 within 8
cycles) and CONFIG against its own parameters. A small host responder then returns D2H
credits from the block's first H2D credit return and answers one RdShared with GO-S and
data. A 64-byte read on port 0 must send exactly that RdShared and return the host's
line, the same read again must hit and return it without a host request, and at the end
the host must hold all 16, 4 and 4 H2D credits.

Verilator compiles the ASAP7 cell models, their UDP tables included (their specify
blocks are ignored), but its module inlining does not finish on the whole netlist. A
build of the reduced netlist with the cell models was stopped after 53 min at 8.0 GB,
still in that pass, and the `dh_arb` part alone (58,074 cells) spent 112 s of its 287 s
there. The Verilator run therefore takes the netlist through `syn/netlist_flat.tcl`, in
which Yosys replaces each cell by the function of its liberty cell, flattens the design
and keeps the macros as black boxes. `tb_top` is built on the result with the macro
models and its bound protocol checkers, the shell `dv/gate/dh_top.sv` standing in for
the RTL `dh_top` with its parameters and typed ports, and runs `smoke_rdshared` seed 1
from random initial state.

`make netlist-sim` on that netlist of the reduced build passed both runs in 53 min 56 s, its
steps one after the other on the shared eight-core machine with `JOBS=2`, as in the
table below.

| Step | Result | Time | Peak memory |
| --- | --- | --- | --- |
| Icarus compile | | 138 s | 8.1 GB |
| Icarus run from X (105 cycles) | passed, every control output known from the reset on | 139 s | 3.1 GB |
| Yosys flattening (1,929,604 cells) | | 489 s | 12.9 GB |
| Verilator | | 860 s | 10.6 GB |
| C++ compile | | 1,607 s | 0.9 GB |
| `smoke_rdshared` seed 1 (166 cycles) | passed | 0.9 s | 38 MB |

The same Verilator build also passed `go_before_data`, `data_before_go`,
`reset_mid_traffic`, `random_mixed` (seeds 1 and 2), `atomics_each`, `evict_each` and
`credit_full`, each with seed 1 unless named, when run by hand (0 to 42 s each).

The netlist of the present RTL and the default build's netlist have not been simulated. Its flattening would need about two
and a half times the memory of the reduced build's.

### CI time

`.ci/run` was run twice on the present design, each time in a fresh clone with an empty
HOME (`env -i HOME=<empty folder> PATH=$PATH CI=true bash .ci/run`, `JOBS` the eight
cores of the machine) and a compiler cache (`CCACHE_DIR`) outside the clone. Both closed
with `438 passed, 0 failed` (`make test` 434 passed and the 14 listed known failures
failed as listed, lint, elab, the 9 proofs, and the mutants with 128 killed, 2 waived and
2 equivalent). The table gives the time of each, measured with `/usr/bin/time`.

| Compiler cache | Wall clock | Processor time | `make test` | Mutants |
| --- | --- | --- | --- | --- |
| filled for the top-level builds, cold for the mutant copies | 52 min 51 s | 13,304 s | 1,631 s | 1,535 s |
| filled for every build by the run above | 20 min 54 s | 8,973 s | 691 s | 563 s |

The first run was made on the commit before the fourth phase of `pull_second_offer`, with
the same RTL, and shared the machine with other builds. No run with a cold cache for every
build was made on the present design. No two-core run was made. The processor times
spread over two cores give about 111 min and 75 min, which assume that two cores are kept
as busy as eight and are estimates, not measurements.

## Known issues

The items below are open. Every test named as failing is listed in
`dv/tests/known_fail.txt`.

- A read or atomic that is not its port's oldest line owed on R, and finds every allowed
  way of its set pending or kept, waits for a way for as long as the engines of the kept
  reads take R slowly without holding it for 1,024 cycles. No bound is given for it.
- The reference model cannot see at the pins which way an atomic took or when a kept
  line was given up, so it accepts a kept read's second request after any atomic of the
  set that came while the kept read's port may have waited for its oldest data, and
  after any R hold of 1,024 cycles, even if the line was taken before the hold ended.
- A non-allocating read whose data finds no return-slot credit is dropped at its fill and
  sent again, as the specification states. A read that is not its port's oldest line gets
  a general credit only while the port has slots to spare, so such a read can be sent
  many times (548 of 778 RdCurr in `keep_mixed_set` seed 1 were dropped).
- A snoop of a line that several ports write with interlocked partial write hits, and
  that parks on a write tracker there, is answered within 40 cycles with little margin
  (on the pick order before the kept writes went ahead of the other ports,
  `contention_snoops` seeds 1 to 30 took 30 to 39 cycles when measured from the H2D Req
  alone; the listed seeds now take 28 to 32 cycles, and seeds 1 to 30 take 23 to 33).
  About 10 of those cycles pass between the tracker's release and the snoop's next
  presentation. The hold of new
  writes to the line of a parked snoop compares the head of every port with the 16
  snoop queue lines, which is 128 line compares in `dh_arb`, and no proof covers it.
  The line of the snoop presented in a bank is compared with the port heads from a
  registered copy, so in a snoop's first cycle the bank picks the snoop or nothing.
- A snoop parked on a tracker whose primary is a write or atomic is answered after the
  tracker's fill, the primary's urgent replay and the same-line interlock of that write.
  Its answer is bounded only through the 24-cycle fill bound that `dh_mshr_chk` asserts,
  and that bound together with the replay's path (about 18 cycles from F2 to the answer)
  exceeds 40 cycles, so the 40-cycle figure rests on fills that are granted well inside
  their bound.
- `free_spread_quiet`, `free_refill_race`, `free_storm` and `free_part_bursts` send 128
  reads of one bank after a quiet period and require every D2H request within a bound
  that the test derives from the free-list rules of the architecture (section Trackers),
  taking each refused request's retry as 6 cycles and the partition's last four credits
  as 8. The last tracker comes 3 cycles late in seven of the fifteen default runs (186
  against 183 cycles, `free_storm` seed 2 among them since the registered snoop compares), and the reduced and wide builds are 2 to 11 cycles late. The last
  six trackers held by the other banks come back at gaps of 5 to 17 cycles, each after the
  refused request has been presented again. The architecture states neither the retry
  loop of a port nor the credit grants near a partition's last credit in cycles, so it is
  not settled whether the block or the derived bound is off.
- A starved bank keeps a freed index for at most 32 cycles without a credited request
  of its own. An index handed back can reach another bank whose refusal flag is stale
  and wait there 32 cycles more, so a few hand-backs could exceed the 100 cycles that
  `free_starved_keep` allows from a GO to the take (its worst seed takes 61). A bank
  with a non-allocating operation at T1 to T3 in every cycle never hands back an index.
- Settings whose reserves leave a partition with misses no tracker, eviction entry or
  write-pull slot are not allowed by the specification, but the block does not refuse
  them. Such a partition's requests that need one wait without end.
- A flush operation waits for a cycle without a fill grant in its bank, so an unbroken
  stream of fills into one bank would hold it, and with it the bank's partial writes and
  atomics. The flush bound of the specification counts only the cycles in which the bank
  serves no snoop, fill or port with deficit.
- A port stays in the credit order of its partition for 8 cycles after its last credit
  request, so a credit freed in that time can wait up to 8 cycles for it while another
  port could use it. The shares by weight rest on that hold (`credit_share_weights`,
  worst 0.90% against 5%). `weight_zero` is 1.57% to 3.11% off its share (seeds 1 to 8,
  against 5%).
- A new write or atomic is held while an older head of another port for the same line
  has deficit or is kept, and a kept head that is owed goes ahead of the other ports in
  age order. The age order of the heads adds 64 flops and 56 line compares ahead of the
  bank pick. The derivation of the interlock bound counts neither snoops, urgent
  replays and fills nor the picks taken while no owed port is ready, and a kept write
  displaced from its head by an urgent replay loses its kept flag and age when that
  replay is picked.
- `snoop_park_wake` sends snoops 0 to 6 cycles after the GO of read, partial-write and
  atomic trackers with merged reads, but no cover point shows which of those snoops
  parked in exactly the cycle of the wake. That case is shown at the top level only for
  a full-line write (RdOwnNoData, `snoop_park_after_wake`) and otherwise in the `port`
  unit test.
- `fill_set_b_held` takes a write as done in the cache at its first BVALID, which it can
  do because each port keeps one write open. The snoop reference of the other tests
  bounds the cycle a pending write is performed by the line's last B, which is lenient
  when that B is held behind older writes of its ID or belongs to a write begun after
  the snoop.
- The request stage of each port holds a third full entry (the aside), with its line of
  write data, so that a replay is never refused behind two credit requests. This adds
  about 5,200 flops to `dh_arb`.
- `credit_replay_deadlock` fills a partition's credits with trackers that wait for one
  port's replays and runs to completion, but it did not reach the dropped permit from the
  pins on the unfixed design. The fault is reached only by the `arb_permit` unit test.
- Write-backs sustain 0.100 lines per cycle and write pulls 0.2055 (0.1956 in the reduced
  build), below the ceilings of 0.11 and 0.22 that 16 eviction entries and 32 pull slots
  give over the 144-cycle round trip. An eviction entry is reused about 9.9 cycles after
  its pull data, most of that time queued for the eviction table's single request
  register. `writeback_rate` and `pull_rate` accept figures down to 10% below the
  ceiling. The reduced build's 0.1956 pulls per cycle is below the 0.198 that `pull_rate`
  accepts, and that build's test list does not include `pull_rate`.
- The return-slot grant of a merge wake counts a slot for the pick whenever any eligible
  entry needs one, whichever entry is picked, so merged reads go back to their ports more
  often than the slots in use require. Completions from `dh_mshr` are no longer affected,
  because they use return-slot credits granted ahead of time.
- A port lends general return-slot credits only while no entry waits for its pick, and a
  recalled credit frees its slot two cycles after the recall is decided. A non-cacheable
  read whose completion finds no usable credit has its data discarded and is sent again,
  as it was when a slot was refused.
- The `.ci/run` with a cold cache for the mutant copies used 13,304 s of processor time,
  about 111 min over two cores by estimate, against the 100-minute budget (see CI time).
  A run with every cache cold was not timed on the present design and takes longer.
- The tracker credit count of the request stage is not covered by a closed-loop unit test.
- The random generator skips an atomic whose own bytes the reference model still holds
  open after a line dropped on GO-Err, so those bytes see fewer atomics until a later drop
  settles them.
- Mutant row 76 (an atomic's old value kept out of its return slot) is not killed by its
  directed test `model_atomic_dropped_line`, because the atomics of that test follow a
  read of the same line. `random_partitions` kills it.
- `p7_replay_swap` and `p10_merge_credit` set up their cases through the ports only. No
  cover point shows that the request stage's swap or the fill grant with a merged request
  was reached inside the block.
- The Verilator run of `make netlist-sim` simulates the liberty functions of the
  netlist's cells, flattened by Yosys, and not the ASAP7 Verilog cell models, because
  Verilator does not finish inlining those models into the whole netlist. The two
  descriptions of a cell are not compared. The Icarus run uses the Verilog models.
- Only a netlist of the reduced build has been simulated, in zero delay, with one
  directed read in Icarus and one top-level test in `make netlist-sim`, and that netlist
  was synthesized before the reset stages and the mends of the credit order, the GO
  state of RdOwnNoData and the pull after GO-Err. Neither the present RTL's netlist nor
  the default build's netlist has been simulated.
- The saturation of the `dh_h2drx` error backlog is not reached in simulation, because
  it needs more than four billion errors.
- The carry of a 48-bit counter is tested only in the `dh_csr` unit test, by a deposit
  below the wrap, because a carry takes 2^32 cycles at the top level.
- The pool-wide credit proof runs at two ports, and its six-port form was undecided after
  ten minutes. The free-list proof runs at four trackers only.
- The rumur pipeline model still has a two-entry request stage without the permit drop,
  and does not hold the changes of the request stage, the lookup pick and the flush hold.
- The Verible flags remove the column alignment of `localparam` lines in packages and
  classes, and about 80 lines of the formatted testbench stay over 100 columns, mostly
  strings that Verible does not break.
- The block does not meet 575 MHz. `dh_evict` misses it by 621.5 ps, `dh_mshr` by
  179.4 ps, `dh_port` by 189.6 ps, `dh_data` by 89.8 ps and `dh_tag` by 30.1 ps under
  the present constraints (see Timing). `dh_arb` closes at floorplan with 1.0 ps to
  spare. `dh_snp` closes at floorplan but misses by 27.1 ps after detailed route.
- The whole design has not been synthesized or timed with `make top-timing` on the
  present RTL, and only `dh_d2hreq`, `dh_h2drx`, `dh_snp`, `dh_csr` and `dh_amo` have
  been routed with the present constraints, so the sign-off of the reset release, the zero input minimum and
  the hold across unit boundaries has not been repeated for the other units. Hold
  across the boundaries with the real clock latencies of the separately built trees cannot be checked without a layout of the whole block, which
  does not fit the machine.
- The fanout buffering of the synthesis recipe builds chains of buffers instead of
  balanced trees (17 levels on `tag_outcome_t3` and 14 on `h2drx_mshr_go` inside
  `dh_mshr` in the netlist before the registered boundaries), and the floorplan repair keeps them. ABC's buffering has no option for
  balanced trees, and the shallower trees that its fanout and gain limits give made
  `dh_tag` slower (-77.9 ps against -36.7 ps), so the recipe is kept. A tree rebuild
  after synthesis was not tried.
- `dh_evict` could not be routed in two attempts with `make pnr UNIT=dh_evict
  NETLIST=top`. Clock tree synthesis left hold violations down to -455 ps at the data
  inputs of its register-file macros. Those inputs are driven almost directly from the
  unit's input ports, whose minimum delay was measured from the ideal clock edge, and a
  timing run of the unit's netlist with a common clock latency of 492 ps on every flop
  and macro gives the same -455 ps. The constraints now measure the port delays from the
  clock pin of a flop in the unit, so they carry the tree latency after clock tree
  synthesis, but `dh_evict` has not been laid out with them.
