# Dehradun-DCOH

Dehradun-DCOH is a CXL.cache device coherency agent for a Type 1 accelerator, written in
SystemVerilog. It keeps a 128 KiB, 8-way, four-bank MESI cache of host memory for up to
eight AXI5 engine ports, tracks up to 128 host requests, separates up to eight partitions,
and moves one 64-byte line per cycle in each direction on the host channels. The whole
block runs on one clock, aimed at 575 MHz in ASAP7.

The specification is in `doc/interface.rst`, the microarchitecture in
`doc/architecture.rst`, and the design review with its tests in `doc/design_review.rst`.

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

- Eight AXI5 subordinate ports (2 to 8 by parameter), 256-bit, INCR and WRAP bursts of
  any legal length with one line request per line touched (a WRAP burst that starts
  inside a line included), narrow transfers, per-ID ordering, write lines assembled with
  byte masks before issue, AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare executed in
  the cache on lines held E or M. FIXED bursts answer SLVERR, exclusive accesses OKAY
  with no effect.
- Four bank pipelines with a lookup lane and a fill lane, tags in 1R1W register files,
  MESI state, partition-masked tree PLRU, same-line interlock, same-set forwarding and
  bypass of the decisions ahead, data in two way groups per bank with SECDED (72,64).
- 128 trackers (32 to 128) with address CAM, GO and data paired by index in either
  order, per-bank request and fill queues, non-cacheable results (RdCurr, GO-I, GO-Err)
  delivered once and never cached. The fields the fill lane and the host request queues
  need are kept in per-bank 1R1W RAMs beside the tracker table.
- Secondary misses merge into a live tracker, one request per port: reads into RdShared,
  RdAny, RdOwn and RdOwnNoData trackers, writes and atomics into RdOwn and RdOwnNoData.
  Merged requests are served after the primary has passed T2, and go back to their ports
  as new requests when a snoop waits on the tracker or the host answers GO-I or GO-Err.
- A write carried by an RdOwn or RdOwnNoData that the host answers with GO-I is sent
  again by the same tracker, as WrInv with its byte mask or as ItoMWr for a full line.
- D2H requests RdCurr, RdShared, RdOwn, RdAny, RdOwnNoData, ItoMWr, WrCur, WrInv,
  CLFlush, CleanEvict, DirtyEvict and CacheFlushed. Snoops SnpData, SnpInv and SnpCur
  answered as prior state, final state and forwarded-data flag, with a dedicated snoop
  slot in every bank and a 16-entry snoop queue.
- A 16-entry write-back buffer and 32 write-pull slots, WritePull and GO_WritePull in
  either order with GO, stale flag on data that a snoop already forwarded. Eviction,
  pull and snoop data lines sit in one 1R1W RAM store per bank, and partition occupancy
  is kept in registers, with the offers of one cycle counted in bank order.
- A snoop queue entry owns the snoop data entry of the same index and holds its H2D Req
  credit until its response and forwarded data have left, so withheld D2H Data credits
  stop snoop issue instead of overflowing a queue.
- Eight partitions (1 to 8) with way masks, tracker reserves and pool caps, eviction and
  pull reservations, read and write opcode policies, and per-partition counters of hits,
  misses, snoops, evictions and tracker-full cycles.
- Weighted round-robin per bank that charges every lookup slot to the port it serves
  (new requests, replays and the writes a tracker performs), serves a ready port without
  deficit when no owed port is ready, ranks flush operations between the two, and
  orders tracker credit takes by a second deficit counter per port. Each port's request
  and the flush sequencer's operation are registered in one shared kind of two-entry
  stage, and credit permits are computed a cycle ahead.
- APB4 registers with a C header in `sw/dh_regs.h`, error logs and counters, interrupt,
  and a flush sequencer for flush by address, by partition and flush-all.

## Build and test

The tools are Verilator 5.052, slang, Yosys with slang, ccache (optional, used when
found), and for `make model` the rumur package (`apt-get install rumur`). The test
command is

```
.ci/run
```

which runs `make lint`, `make elab`, `make test` and `make mutants` and closes with a
line `N passed, N failed`. The targets are listed in the table below.

Every build and simulation of `.ci/run` holds one slot of a single job limit (`JOBS`,
by default the number of cores), which is a GNU make jobserver shared with the C++
compiles of the Verilator builds. The default, reduced and wide testbenches build at
once, and each build's tests start as soon as it is ready. Lint and elab run beside
them. The mutants follow and take their unmutated objects from ccache, so a copy
recompiles only the files its fault changed, and a mutant's test stops at its first
failing seed.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Werror` on the default build with its bound checkers |
| `make elab` | Yosys reads the whole design with slang, finds no latch, loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/`, every top-level test in `dv/tests/list.txt`, and the reduced and wide builds of `dv/tests/params.txt` |
| `make unit UNIT=name` | one unit test |
| `make top TEST=name` | one top-level test |
| `make model` | the rumur message and bank pipeline models in `dv/model/` (outside CI) |
| `make synth` | Yosys synthesis of every unit at full default size on its own, with cells, flops and macros per unit (outside CI); `SYNTH_UNITS=dh_top` takes the whole design |
| `make pnr` | the OpenROAD flow with `syn/config.mk` and `syn/constraint.sdc` (outside CI) |
| `make unit-timing UNIT=name` | one unit through the OpenROAD flow to floorplan, with its worst paths (outside CI) |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv`, each on a copy of the tree |

A test listed in `dv/tests/known_fail.txt` runs as usual, and its failure is reported
but does not fail the run. Every such test is in the known-issues list below.

## Measured results

The figures below were measured by `make test` (the top-level test named in each row,
seed 1, default build) unless another target is named. Each target is the requirements'
or the specification's figure.

| Figure | Target | Measured | Test or target |
| --- | --- | --- | --- |
| Idle read hit, AR handshake to first R beat | at most 10 cycles | 10 cycles | `hit_latency` |
| Tracker loop with a 144-cycle host | at most 154 cycles | 154 cycles | `tracker_loop` |
| A1: H2D data lines per cycle, eight ports streaming reads | at least 0.8 | 0.81 | `a1_stream` |
| A2: worst snoop answer with trackers full | at most 40 cycles | 32 cycles | `a2_snoop_latency` |
| Snoop answer while a partition's quota is exhausted | at most 40 cycles | 31 cycles | `quota_snoops` |
| Snoop parked on 16 trackers with data held, answer after data and write | at most 40 cycles | 7 cycles | `snoop_data_parked` |
| A3: partition B p99 hit latency and bandwidth beside partition A | within 10% | p99 31 to 31 cycles (0%), bandwidth -0.87% | `a3_isolation` |
| A4: worst port deviation from its weighted share, four phases of 200,000 cycles | within 5% | 0.39% (misses at 4:2:1:1); equal weights 0.03% | `a4_fairness` |
| Credit takes per port at 4:2:1:1 with the partition short of credits | within 5% | 0.26% | `credit_order` |
| Write-backs per cycle, 144-cycle host | 0.11 (stated limit) | 0.100 | `writeback_rate` |
| Write pulls per cycle, 144-cycle host | 0.22 (stated limit) | 0.206 | `pull_rate` |
| Merges in the random merge test (eight ports on a few lines, GO-I, GO-Err, snoops) | at least one | 3,452 merges, 83 GO-I re-issues | `random_merge` |
| Message model, one line, exhaustive with liveness | no error | 23,316 states, 2 s | `make model` |
| Message model, two lines in one way, depth 21 | no error | 7,935,797 states, 297 s | `make model` |
| Bank pipeline model, one bank, exhaustive | no error | 3,058,401 states, 189 s | `make model` |
| One-line RTL faults in `dv/mutants/table.tsv` (deliberate test bugs, run on copies) | every row killed, at most two waived | 36 killed, 2 waived (rows 2 and 30), of 38 | `make mutants` |

Mutant rows 2 and 30 are waived, each with a reason in `dv/mutants/waived.txt` that holds
for every input. Row 2 sets the read-modify-write busy window of `dh_tag_bank` at reset,
and no miss reaches T1 before the window has shifted out. Row 30 only lengthens the
settling wait at the end of a flush walk by two cycles.

The model times were measured on a machine running several other builds at once. The
depth-bounded run of the two-line message model came within 3 s of the script's
300-second limit there. An earlier run of the same model to the same depth counted
7,228,218 states, so its state count varies between runs.

Per-unit timing at the slow corner against the 1739 ps period was measured with
`make unit-timing UNIT=<unit>` (the OpenROAD flow to floorplan with timing repair, 30% of
the period as maximum input and output delay). Each row was measured after the unit's
last change. `dh_evict` was run twice on its final RTL, with the same result.

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| `dh_data` (24 macros) | 171,460 | +742 ps |
| `dh_h2drx` (128 trackers) | 4,477 | +487 ps |
| `dh_csr` | 23,976 | +468 ps |
| `dh_amo` | 11,213 | +457 ps |
| `dh_snp` | 20,795 | +323 ps |
| `dh_d2hreq` | 790 | +237 ps |
| `dh_arb` | 149,994 | +23 ps |
| `dh_evict` (36 macros) | 45,148 | +2 ps |
| `dh_tag` (24 macros) | 91,740 | +1 ps |
| `dh_mshr` (128 trackers, 20 macros) | 336,910 | -85.6 ps (fails) |
| `dh_port` (one of eight) | 110,511 | -836 ps (fails) |

H2D Rsp and H2D Data are decoded from the input pins without a register stage, because
`dh_h2drx` keeps +487 ps through its tracker-status multiplexer with the full input
delay.

`make synth` synthesizes each unit on its own at the default size. The units below were
synthesized after their last change. `dh_mshr` took 18 min 25 s on a machine that was
running other builds.

| Unit | Instances | Cells each | Flops each | Macros each |
| --- | --- | --- | --- | --- |
| `dh_mshr` | 1 | 259,251 | 26,611 | 20 |
| `dh_data` | 1 | 143,466 | 24,256 | 24 |
| `dh_arb` | 1 | 113,004 | 15,585 | 0 |
| `dh_port` | 8 | 88,232 | 9,132 | 9 |
| `dh_tag` | 1 | 73,742 | 11,792 | 24 |
| `dh_evict` | 1 | 40,468 | 4,470 | 36 |
| `dh_csr` | 1 | 19,952 | 4,432 | 0 |
| `dh_snp` | 1 | 18,248 | 2,020 | 0 |
| `dh_h2drx` | 1 | 4,094 | 590 | 0 |
| `dh_d2hreq` | 1 | 475 | 73 | 0 |

The whole design has not been synthesized in one run, and `make pnr` has not been run.

Besides the acceptance tests, `make test` runs eleven unit tests and the 105 directed and
random top-level runs of `dv/tests/list.txt` in the default build, 27 of them again in a
reduced build (2 ports, 32 trackers, 32 KiB, 1 partition) and ten in a wide build
(5 ports, 96 trackers, 256 KiB, 3 partitions). The reference model checks every read
value, every D2H message and every snoop answer, and the bound checkers hold the AXI,
APB and host-channel handshakes and credits. Data errors are injected at the top level
by flipping stored bits of the data RAM model from the testbench. `make lint` is clean,
and `make elab` finds no latch, loop, undriven or multiply driven net and gives no
warning.

`.ci/run` was timed in a fresh clone with an empty HOME. With all eight cores
(`env -i HOME=<empty folder> PATH=$PATH .ci/run`) it took 12 min 29 s for 156 passed
checks, while a unit layout run and a synthesis shared the machine. Limited to two cores
(`env -i HOME=<empty folder> PATH=$PATH JOBS=2 taskset -c 0,1 .ci/run`) it took
29 min 23 s. That run was made on an earlier commit, before the reference-model fix, the
owner eviction counter, the eviction-entry GO check, the port's line count and three
tests were added. Most of that time is the three testbench builds: the tests
are static methods of one class, so Verilator emits each as its own function, and
`--output-split-cfuncs` keeps the generated functions small enough for the C++ compiler.
The 105 default-build runs take about 12 minutes of processor time together, of which
`a4_fairness` takes about 4.5.

## Known issues

The items below are open. Failing tests among them are listed in
`dv/tests/known_fail.txt`, which lists none at present.

- `dh_port` misses 575 MHz by 836 ps with 3,306 violating endpoints after floorplan
  timing repair (`make unit-timing UNIT=dh_port`). The worst paths run from the request
  table through the R start selection and the return-slot logic, and the worst endpoint
  is a return-slot free flag. A split of the port's
  scheduler from its request table, which picked R lines and granted return slots from
  registered state, measured -73 ps with 4 violating endpoints (all on the new line
  count), but with it `random_partitions` seeds 2 and 3 returned read data outside the
  reference model's window (seed 2, cycle 34,632, port 5, line 0x6aa03 byte 33: 0xe4
  seen, 0x77 or 0xbe expected). The cause was not found, so the split is not in this
  build.
- `dh_mshr` at 128 trackers misses 575 MHz by 85.6 ps after floorplan timing repair
  (`make unit-timing UNIT=dh_mshr`, 336,910 cells after synthesis, 16 violating
  endpoints). Every failing endpoint is a GO state or GO-seen bit of the T2 lookup
  result, on the path from the H2D GO through a per-tracker decode and the match
  multiplexer. Comparing the GO's tracker index once with the index the address search
  found removes that decode; it passed the tracker tests but could not be timed in the
  time available, so it is not in this build. The flow's own synthesis of the unit took
  83 minutes.
- The whole design has not been synthesized in one run, and `make pnr` has not been run.
- Write-backs reach 0.100 per cycle (`writeback_rate`) against the specification's
  stated limit of 0.11. An entry is reused about 9.9 cycles after its pull data: 2.0
  cycles from the release to the next allocation, 6.5 cycles queued for the eviction
  table's single request register, because entries free and reallocate in bursts, and
  0.9 cycles waiting for D2H Req. Giving eviction requests priority on D2H Req raised
  the rate to 0.102 but lengthened the worst snoop answer of `a2_snoop_latency` from 27
  to 33 cycles, so it was not kept.
- `dh_tag` meets 575 MHz by 1 ps and `dh_evict` by 2 ps, so neither has margin for a
  later change or for the whole-design flow.
- A port held by the same-line interlock keeps its bandwidth share (`deficit_reload`),
  but no test bounds or reports its latency. With the arbiter before its request stage,
  its p99 rose from 125 to 171 cycles.
- The specification gives no bound on how often a merged request can be sent back to
  its port (after GO-I, a waiting snoop, or no free return slot), and no bound on how
  late a victim's eviction request may leave after its allocation (53 cycles were seen
  with D2H credits withheld).
- The engine agent does not compare the bytes of a WRAP read below the burst's start
  address, so the data of the wrapped beats of a WRAP read that starts inside its wrap
  window is not checked (`random_mixed`, `axi_bursts`).
- The reference model keeps a read history for every line ever read, so `a4_fairness`
  peaks at about 5.9 GB of memory.
- The carry of a 48-bit counter into its high half has no top-level test. The counters
  are read-only and the fastest moves once per cycle, so a carry takes 2^32 cycles;
  `counter_latch` checks the latch and the count without a carry.
- The coverage and formal targets are not built.
