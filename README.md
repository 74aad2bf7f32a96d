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
  any legal length, narrow transfers, per-ID ordering, write lines assembled with byte
  masks before issue, AtomicStore, AtomicLoad, AtomicSwap and AtomicCompare executed in
  the cache on lines held E or M. FIXED bursts answer SLVERR, exclusive accesses OKAY
  with no effect.
- Four bank pipelines with a lookup lane and a fill lane, tags in 1R1W register files,
  MESI state, partition-masked tree PLRU, same-line interlock, same-set forwarding and
  bypass of the decisions ahead, data in two way groups per bank with SECDED (72,64).
- 128 trackers (32 to 128) with address CAM, GO and data paired by index in either
  order, per-bank request and fill queues, non-cacheable results (RdCurr, GO-I, GO-Err)
  delivered once and never cached.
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
  orders tracker credit takes by a second deficit counter per port.
- APB4 registers with a C header in `sw/dh_regs.h`, error logs and counters, interrupt,
  and a flush sequencer for flush by address, by partition and flush-all.

## Build and test

The tools are Verilator 5.052, slang, Yosys with slang, and for `make model` the rumur
package (`apt-get install rumur`). The test command is

```
.ci/run
```

which runs `make lint`, `make elab`, `make test` and `make mutants` and closes with a
line `N passed, N failed`. The targets are listed in the table below.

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
| Idle read hit, AR handshake to first R beat | at most 10 cycles | 9 cycles | `hit_latency` |
| Tracker loop with a 144-cycle host | at most 154 cycles | 153 cycles | `tracker_loop` |
| A1: H2D data lines per cycle, eight ports streaming reads | at least 0.8 | 0.81 | `a1_stream` |
| A2: worst snoop answer with trackers full | at most 40 cycles | 25 cycles | `a2_snoop_latency` |
| Snoop answer while a partition's quota is exhausted | at most 40 cycles | 25 cycles | `quota_snoops` |
| Snoop parked on 16 trackers with data held, answer after data and write | at most 40 cycles | 10 cycles | `snoop_data_parked` |
| A3: partition B p99 hit latency and bandwidth beside partition A | within 10% | p99 26 to 28 cycles (+7.7%), bandwidth -2.8% | `a3_isolation` |
| A4: worst port deviation from its weighted share, four phases of 200,000 cycles | within 5% | 0.46% (misses at 4:2:1:1); equal weights 0.01% | `a4_fairness` |
| Credit takes per port at 4:2:1:1 with the partition short of credits | within 5% | 0.22% | `credit_order` |
| Write-backs per cycle, 144-cycle host | 0.11 (stated limit) | 0.094 (fails) | `writeback_rate` |
| Write pulls per cycle, 144-cycle host | 0.22 (stated limit) | 0.209 | `pull_rate` |
| Message model, one line, exhaustive with liveness | no error | 23,316 states, under 1 s | `make model` |
| Message model, two lines in one way, depth 21 | no error | 7,228,218 states, 46 s | `make model` |
| Bank pipeline model, one bank, exhaustive | no error | 3,058,401 states, 94 s | `make model` |
| One-line RTL faults in `dv/mutants/table.tsv` (deliberate test bugs, run on copies) | every row killed, at most two waived | 32 killed, 1 waived as equivalent, of 33 | `make mutants` |

The models were last run before the arbiter and eviction storage were rebuilt, and
`make model` was not repeated since.

Per-unit timing at the slow corner against the 1739 ps period was measured with
`make unit-timing UNIT=<unit>` (the OpenROAD flow to floorplan with timing repair, 30% of
the period as maximum input and output delay). Each row was measured after the unit's
last change.

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| `dh_data` (24 macros) | 171,460 | +742 ps |
| `dh_csr` | 21,810 | +485 ps |
| `dh_snp` | 20,795 | +323 ps |
| `dh_h2drx` (128 trackers) | 4,479 | +505 ps |
| `dh_amo` | 11,213 | +457 ps |
| `dh_d2hreq` | 790 | +237 ps |
| `dh_tag` | 83,995 | -333 ps (fails) |
| `dh_evict` (36 macros) | 45,098 | -715 ps (fails) |
| `dh_arb` | 86,183 | -1061 ps (fails) |
| `dh_mshr` at 32 trackers | 109,232 | -99 ps (fails) |
`dh_port` has not been timed. H2D Rsp and H2D Data are decoded from the input pins
without a register stage, because `dh_h2drx` keeps +505 ps through its tracker-status
multiplexer with the full input delay (+112 ps after placement).

`make synth` synthesizes each unit on its own at the default size. The units below were
synthesized after their last change.

| Unit | Instances | Cells each | Flops each | Macros each |
| --- | --- | --- | --- | --- |
| `dh_port` | 8 | 70,421 | 8,871 | 9 |
| `dh_tag` | 1 | 69,344 | 11,384 | 24 |
| `dh_data` | 1 | 143,466 | 24,256 | 24 |
| `dh_csr` | 1 | 18,080 | 4,432 | 0 |
| `dh_h2drx` | 1 | 4,142 | 590 | 0 |
| `dh_d2hreq` | 1 | 475 | 73 | 0 |

Besides the acceptance tests, `make test` runs eleven unit tests and the directed and
random top-level tests of `dv/tests/list.txt` in the default build, 27 of them again in a
reduced build (2 ports, 32 trackers, 32 KiB, 1 partition) and ten in a wide build
(5 ports, 96 trackers, 256 KiB, 3 partitions). The reference model checks every read
value, every D2H message and every snoop answer, and the bound checkers hold the AXI,
APB and host-channel handshakes and credits. Data errors are injected at the top level
by flipping stored bits of the data RAM model from the testbench. `make lint` and
`make elab` are clean.

## Known issues

The items below are open. Failing tests among them are listed in
`dv/tests/known_fail.txt`.

- Secondary misses are not merged. A second request to a line with a live tracker parks
  until the tracker's release and then replays as a hit. A build of merging in the
  trackers hung `random_mixed` on every seed (a read merged into an RdOwn tracker was
  never served) and was taken out again. The merge tests pass on the park-and-replay
  behaviour, which the pins cannot tell from a merge except by the partition credit
  the replay takes.
- A RdOwn carrying a write that is answered with GO-I completes the write with SLVERR
  instead of re-issuing it as WrInv or ItoMWr (`go_i_rdown_write` fails).
- `writeback_rate` measures 0.094 write-backs per cycle against the stated 0.11. An
  eviction entry is reused about 21 cycles after its pull data, spent on the release,
  the offer, the wake of the parked miss, its replay and the D2H Req.
- Timing at 575 MHz is not met. `dh_tag` misses by 333 ps on paths from the fill-lane
  input. `dh_evict` misses by 715 ps after two rounds of fixes (its best run was -149 ps
  on the previous RTL, where timing repair buffered the read index that drives 37 RAM
  address pins, and this run did not). `dh_arb` misses by 1061 ps on the path from a
  port's request to its ready, because the I stage ranks, checks credits and interlocks
  and muxes the operation in one cycle and has not been pipelined. `dh_mshr` at 32
  trackers misses by 99 ps into the free-list ring, whose writes now take the idle offers
  that banks hand back as well as the freed trackers.
- `dh_port` has not been timed, and `dh_mshr` has not been timed or synthesized at 128
  trackers (synthesis did not end in 70 minutes, because the tracker table has 39 read
  ports). `dh_arb`, `dh_evict`, `dh_snp` and `dh_mshr` have not been synthesized by
  `make synth` since their last change. The whole design has not been synthesized in one
  run, and `make pnr` has not been run.
- A port held by the same-line interlock keeps its bandwidth share (`deficit_reload`,
  -1.6%), but its p99 latency rises from 125 to 171 cycles, which no test bounds.
- The specification does not give where a line sits in the data RAM, the SECDED word
  layout, or whether an uncorrectable error in a word that a partial write does not
  touch aborts the write. The data-error tests take the first two from the data unit
  bench and always touch the bad word.
- The coverage and formal targets are not built.
