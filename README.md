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
  either order with GO, stale flag on data that a snoop already forwarded.
- Eight partitions (1 to 8) with way masks, tracker reserves and pool caps, eviction and
  pull reservations, read and write opcode policies, weighted round-robin port
  arbitration, and per-partition counters of hits, misses, snoops, evictions and
  tracker-full cycles.
- APB4 registers with a C header in `sw/dh_regs.h`, error logs and counters, interrupt,
  and a flush sequencer for flush by address, by partition and flush-all.

## Build and test

The tools are Verilator 5.052, slang, Yosys with slang, and for `make model` the rumur
package (`apt-get install rumur`). The test command is

```
.ci/run
```

which runs `make lint`, `make elab` and `make test` and closes with a line
`N passed, N failed`. The targets are listed in the table below.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang `-Werror` on the default build with its bound checkers |
| `make elab` | Yosys reads the whole design with slang, finds no latch, loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/` and every top-level test in `dv/tests/list.txt` |
| `make unit UNIT=name` | one unit test |
| `make top TEST=name` | one top-level test |
| `make model` | the rumur message and bank pipeline models in `dv/model/` (outside CI) |
| `make synth` | Yosys synthesis of the default build (outside CI) |
| `make pnr` | the OpenROAD flow with `syn/config.mk` and `syn/constraint.sdc` (outside CI) |

A test listed in `dv/tests/known_fail.txt` runs as usual, and its failure is reported
but does not fail the run. Every such test is in the known-issues list below.

## Measured results

RESULTS

## Known issues

KNOWN
