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
figure.

| Figure | Target | Measured | Test or target |
| --- | --- | --- | --- |
| Idle read hit, AR handshake to first R beat | at most 10 cycles | 9 cycles | `hit_latency` |
| Tracker loop with a 144-cycle host | at most 154 cycles | 153 cycles | `tracker_loop` |
| A1: H2D data lines per cycle, eight ports streaming reads | at least 0.8 | 0.81 | `a1_stream` |
| A2: worst snoop answer with trackers full | at most 40 cycles | 27 cycles | `a2_snoop_latency` |
| Snoop answer while a partition's quota is exhausted | at most 40 cycles | 25 cycles | `quota_snoops` |
| A3: partition B slowdown beside partition A | at most 10% | 19.2% (fails) | `a3_isolation` |
| A4: worst port deviation from its weighted share | at most 5% | 90% at 4:2:1:1 with trackers contended; equal weights within 0.4% (fails) | `a4_fairness` |
| Message model, one line, exhaustive with liveness | no error | 23,316 states, under 1 s | `make model` |
| Message model, two lines in one way, depth 21 | no error | 7,228,218 states, 46 s | `make model` |
| Bank pipeline model, one bank, exhaustive | no error | 3,058,401 states, 94 s | `make model` |
| One-line RTL faults in `dv/mutants/table.tsv` (deliberate test bugs, run on copies) | every row killed, at most two waived | 30 killed, 2 waived as equivalent, of 32 | `make mutants` |

Per-unit timing at the slow corner against the 1739 ps period was measured with
`make unit-timing UNIT=<unit>` (the OpenROAD flow to floorplan with timing repair, 30% of
the period as input and output delay). The units too large for that flow were timed at
reduced size, as noted.

| Unit | Cells | Worst setup slack |
| --- | --- | --- |
| `dh_data` (24 macros) | 171,460 | +742 ps |
| `dh_csr` | 21,850 | +435 ps |
| `dh_snp` | 20,313 | +368 ps |
| `dh_h2drx` | 6,248 | +577 ps |
| `dh_d2hreq` | 790 | +237 ps |
| `dh_mshr` at 32 trackers | 102,031 | +2 ps |
| `dh_mshr_cam` and `dh_mshr_freelist` alone at 128 trackers | 43,007 and 17,261 | +185 ps and +619 ps |
| `dh_evict` (with `SYNTH_MEMORY_MAX_BITS=16384`, after synthesis) | 331,940 | -716 ps (fails) |

`dh_port`, `dh_arb` and `dh_tag` have not been timed, and `dh_h2drx` and `dh_mshr` were
timed before their last change.

Besides the acceptance tests, `make test` runs eleven unit tests and 35 directed and
random top-level tests (42 runs with their seeds) in the default build, 27 of them again
in a reduced build (2 ports, 32 trackers, 32 KiB, 1 partition) and nine in a wide build
(5 ports, 96 trackers, 256 KiB, 3 partitions). The reference model checks every read value, every D2H message
and every snoop answer, and the bound checkers hold the AXI, APB and host-channel
handshakes and credits. `make lint` and `make elab` are clean.

## Known issues

The items below are open. Failing tests among them are listed in
`dv/tests/known_fail.txt`.

- `a3_isolation` fails. Partition B's hit rate drops by 19.2% while partition A streams
  misses and runs the false-sharing ping-pong (target 10%). Most of B's lost lookup
  slots go to A's replays, which rank ahead of engine requests, and to A's engine
  requests that win the per-port round-robin. The figure was 11.5% before the tracker
  loop was shortened, which made A's misses faster. Two attempts in the arbiter did not
  reach the target.
- `a4_fairness` fails. Equal weights hold within 0.4% for misses and hits, but 4:2:1:1
  weights do not when tracker credits are the contended resource (worst port 90% off its
  share), because a partition with four or more free credits lets every waiting port
  take one. With one bank's data port contended, 4:2:1:1 is about 9% off.
- Secondary misses are not merged. A second request to a line with a live tracker waits
  for the tracker's release, and the trackers carry no merge list.
- `merge_writes` seed 2 and `merge_nodata_read` fail on one tracker-full cycle, although
  every tracker reaches the host before the first GO. With fewer than four credits left,
  the arbiter permits a take in one token bank per cycle, and a request waiting in
  another bank is counted as a tracker-full cycle while credits remain.
- A RdOwn carrying a write that is answered with GO-I completes the write with SLVERR
  instead of re-issuing it as WrInv or ItoMWr.
- The snoop data queue in `dh_evict` holds 16 lines and nothing limits snoop issue by
  its space. A host that withholds D2H Data credits while sending more than 16 snoops
  to Modified lines would overflow it (the bound checker flags it in simulation). The
  testbench's credit starvation has not reached it.
- Timing at 575 MHz is not shown for the whole design. `make synth` of the full default
  build did not finish in the time tried, `make pnr` has not been run, and `dh_port`,
  `dh_arb` and `dh_tag` have not been timed. `dh_evict` misses by 716 ps after two
  attempts: its quota count for the eviction and pull offers is one cycle of population
  count, sums and compares, and the next step is to keep per-partition occupancy
  counters in registers. Its 48 lines of storage are flops, so the flow needs
  `SYNTH_MEMORY_MAX_BITS` raised for it until they move behind the RAM wrapper. H2D
  messages are decoded straight from the pins through a tracker-status multiplexer,
  which is a path to check at the top level.
- Uncorrectable and correctable data errors cannot be injected at the top-level pins,
  so they are tested only in the `data` unit test.
- The coverage and formal targets are not built yet.
- The specification states two throughput limits: write-backs at 0.11 and write pulls
  at 0.22 lines per cycle with a 144-cycle host. They are not measured.
