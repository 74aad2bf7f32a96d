==========================
Dehradun-DCOH Architecture
==========================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Design
======

The block is a four-bank, 8-way MESI cache behind eight AXI5 engine ports, with a
coherency engine towards the host on the six CXL.cache channels. It runs on one clock
(575 MHz in ASAP7) with one asynchronous active-low reset. The externally visible
behaviour is specified in the interface specification; this document describes how the
units produce it.

Four rules shape every unit.

1. A bank pipeline never stalls. An operation that cannot finish leaves T2 with an
   outcome naming the resource it waits for, and its requester holds it until a release
   of that resource. Snoops therefore always find the pipeline moving.
2. Nothing a snoop or a fill waits for depends on an engine channel. Write data is
   inside the block before the request is issued, atomics hold their return slot from
   issue, and a tracker gives up its address as soon as its line is installed and its
   primary write is done.
3. Every host request names its tracker or eviction entry, and every H2D message names
   it back, so GO and data pair by index in either order.
4. Within a bank an operation never reads a line that an older operation will still
   write, and each T2 decision sees the allocations, evictions and releases of the
   operations ahead of it.

Units
=====

The units and the state they own are listed in the table below. Unit outputs that cross
to another unit are registered, except the T2 paths named in section 3.

============= ============================================================= ==========================================
Unit          Job                                                           State
============= ============================================================= ==========================================
``dh_port``   AXI5 subordinate per engine: bursts to line requests, write   32-entry outstanding table, write line
              line assembly, atomic decode, per-ID response order, parked   buffer, 4 read return slots, B queue
              requests
``dh_arb``    one lookup-lane pick per bank per cycle by weighted           lookup and credit deficit counters,
              round-robin that charges every slot to its port, flush ops    partition credits, group reservations,
              below owed ports, fill-lane grants, partition credits in      recent pick addresses
              weighted order, data-port schedule, same-line interlock
``dh_tag``    bank pipelines I to T2, MESI, pending bit, owner partition,   tag register files, state, pending,
              tree PLRU per partition mask, hit and victim decisions,       RMW-busy and PLRU flops
              same-set forwarding
``dh_data``   data RAMs in two way groups per bank, SECDED (72,64),         data RAM macros
              read-modify-write, one ``dh_amo`` per bank
``dh_mshr``   trackers, address CAM, GO and data pairing, per-bank request  tracker table, fill buffer
              and fill queues, release broadcast, credit return
``dh_d2hreq`` D2H Req channel: tracker, eviction and CacheFlushed requests, D2H Req credit counter
              credits
``dh_h2drx``  H2D Rsp and H2D Data receive, matching to trackers and        input registers
              eviction entries, protocol checks, H2D credit return
``dh_snp``    16-entry snoop queue, per-line order, snoop slot of each      snoop queue, D2H Rsp credits
              bank, D2H Rsp
``dh_evict``  16 eviction entries, 32 write-pull slots, snoop data queue,   entries with address CAM, line storage
              D2H Data and its credits
``dh_amo``    AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare ALU        pipeline registers
``dh_csr``    APB4 registers, counters, error logs, interrupt, flush        registers, counters, flush state
              sequencer
============= ============================================================= ==========================================

Bank pipeline
=============

Lanes and stages
----------------

Each bank has a lookup lane, which takes one operation per cycle, and a fill lane,
which installs lines returned by the host. P is the cycle in which ``dh_arb`` picks an
operation. The stages are given in the table below.

====== ====== ================= ===============================================================
Stage  Cycle  Unit              Work
====== ====== ================= ===============================================================
P      P      ``dh_arb``        pick (snoop, then owed ports, then flush, then other ports),
                                credit take, interlock and group reservation check
I      P+1    ``dh_tag``,       tag register-file read address; tracker and eviction search
              ``dh_mshr``,      keys latched
              ``dh_evict``
T1     P+2    same              tag compare over 8 ways; tracker and eviction CAM match
                                vectors registered
T2     P+3    ``dh_tag``        decision with bypass of the allocations, evictions and
                                releases made ahead of the op; tag, state and PLRU written;
                                data RAM access issued; full-line write hit written
D1     P+4    ``dh_data``       data RAM out
D2     P+5    ``dh_data``       SECDED syndrome and correction, atomic operand aligned
D3     P+6    ``dh_data``       line to port slot, eviction entry or snoop queue; ALU
D4     P+7    ``dh_data``       write bytes or atomic result merged, check bits encoded
D5     P+8    ``dh_data``       RAM write of a read-modify-write or atomic
====== ====== ================= ===============================================================

The fill lane is granted at P without using a lookup slot. F1 reads the fill buffer,
and at F2 (P+3) the line is written into its way group and its state is sent to
``dh_tag``. Same-set updates of both lanes are forwarded to the next T2 decisions.

Hazards
-------

Three mechanisms keep the lanes consistent, and the pipeline model checks all three.

* Same-line interlock. ``dh_arb`` does not pick an op, snoops included, while an older
  write or atomic of the bank will still write that line (from its pick to its D5). It
  keeps the addresses of its picks for 8 cycles. A fill needs no entry there, because
  its tracker holds the address until F2, so an op on that line parks on the tracker,
  and the F2 state update is forwarded to the T2 decisions behind it.
* RMW-busy ways. ``dh_tag`` marks a way from the T2 of a partial write or atomic until
  its D5. Such a way is never chosen as a victim and never flushed. The op that wanted
  it parks on the set (OutParkSet) and wakes on a tracker release in the bank or after
  the D5.
* Way-group reservation. Each way group (ways 0 to 3, ways 4 to 7) has one RAM port.
  ``dh_arb`` reserves at pick the groups of the op's partition mask for P+3, a partial
  write or atomic also for P+8, and a fill its group for P+3. A hit in a group that was
  not reserved leaves T2 without side effects as OutRetry with ``retry_both_groups``,
  and the port re-presents it reserving both groups. Snoops and flushes always reserve
  both. A victim always lies in a reserved group, because it comes from the partition
  mask, so the same check on victims is only a guard. A fill is granted before the
  lookup pick of the same cycle, and a lookup op whose groups collide with it waits.

Outcomes and parking
--------------------

Every lookup op leaves T2 with one outcome on ``tag_outcome_t3``. The outcomes and their
wake-up events are listed in the table below.

================= ==================================================================
Outcome           Meaning and wake-up
================= ==================================================================
OutDone           served; completion follows from ``dh_data``
OutOwned          tracker ``trk`` allocated; the port waits for ``mshr_port_wake``
                  or ``mshr_port_cpl``
OutParkTrk        live tracker on the line; wait for ``mshr_rel_trk`` of ``trk``
OutParkEvict      line in the eviction buffer, or no eviction credit; wait for
                  any ``evict_rel``
OutParkSet        every allowed way pending or RMW-busy; wait for a tracker release
                  in the bank or 8 cycles after a D5
OutParkCredit     atomic in a partition in no-allocate mode; wait for
                  ``csr_port_flush_done``
OutParkSlot       no return slot at a replay; the port handles it
OutRetry          re-present at once, with both groups when flagged; also a read
                  replay that finds its line gone, which is re-presented as new
OutSnoopDone      snoop answer for ``dh_snp``
================= ==================================================================

A release made in cycle c is visible to every T2 decision from cycle c on, and the
release broadcasts are registered, so they reach a port no earlier than the outcome of
any decision that saw the resource live. A port compares a park outcome with the
releases of the same cycle, so no wake-up is lost.

Trackers
========

Life cycle
----------

A tracker is allocated at T2 from the bank's offer (one free index per bank per cycle,
distinct across banks). For a cacheable miss the victim is chosen in the same decision
(partition mask, invalid first, never pending or RMW-busy), the tag is written with the
new tag, owner partition and pending bit, and an E or M victim is moved to an eviction
entry. The request then leaves through the bank's request queue in allocation order.

Each bank holds up to two free indices as its offer. When the free list is empty and a
credited request of one bank found no offer, every bank with no operation at T1 or T2
returns one held index per cycle to the free list, and the starved bank is refilled
first. An idle tracker is therefore never held back by a bank without requests.

GO and data are recorded by index as they arrive. A tracker with a cacheable GO and its
data (GO alone for RdOwnNoData) joins the bank's fill queue. At F2 the line is written
and its state set. What follows depends on the primary.

* Read: the pending bit is cleared, the address released, and the port woken to
  re-present the read, which is then a hit. A snoop waiting for the release may take the
  line first, in which case the read returns to its port as a new request.
* Write or atomic: the state is set but the pending bit is kept (``fill_state_t.keep``),
  the port re-presents the op with ``replay`` and its tracker, and T2 performs it as a
  hit on its own tracker. The pending bit is cleared and the address released by that
  T2. Keeping the pending bit stops the line from being taken as a victim between F2 and
  the replay.
* Non-cacheable (RdCurr, GO-I or GO-Err on a read): the pending way, if any, is
  invalidated at F2 and the address released; the line is offered to the port once and
  dropped if the port has no slot, which frees the tracker and sends the request back
  as new.

A read tracker is freed only after both its GO and its data have arrived, also on GO-I
and GO-Err. The tracker index returns to the free list, and the credit to its
partition, when both the address and the fill-buffer entry are free.

No secondary merge is built. A second request to a line with a live tracker parks on
it. When merging is added, the tracker must keep the address until every merged read has
passed T2 or gone back to its port, so that no merged read finds the address released
before it is served.

Budget
------

The tracker loop, from credit take at P to the credit being usable again, must stay
within 154 cycles with a 144-cycle host, so that 128 trackers carry 0.83 lines per cycle
against the 0.8 target. The budget is split as in the table below.

=============================================== =========
Segment                                         Cycles
=============================================== =========
P to D2H Req send (I, T1, T2, request queue)    4
host, D2H Req send to GO and data at the pins   144
H2D register, tracker flags and fill queue,     6
F1, F2 with release, credit counter
Total                                           154
=============================================== =========

The idle read hit takes AR handshake (cycle 0), port to arbiter (1), I (2), T1 (3),
T2 (4), D1 (5), D2 (6), D3 (7) and R valid (8), two cycles inside the 10-cycle target.

Snoops
======

``dh_snp`` queues up to 16 snoops and presents the oldest ready snoop of each bank on its
snoop slot. A snoop to a line with an
older snoop queued, in flight or parked waits, so one line's snoops are answered in
order. ``dh_arb`` gives the snoop slot priority over every other lookup op, subject only
to the same-line interlock, which delays it by at most one read-modify-write.

At T2 the snoop sees the tag state, the tracker CAM and the eviction CAM. A tracker with
a cacheable GO parks the snoop until its release. A GO recorded by ``dh_h2drx`` is
visible to the T2 decision of every snoop that reached the H2D Req input in the same
cycle or later, which meets the GO-before-snoop rule. An eviction entry before its GO
answers from its own state, forwards dirty data once (``tag_evict_snoop_t2``) and marks
its later pull data stale. Forwarded data from a cached line is read from the RAM at T2
and travels D3 to ``dh_evict`` and out on D2H Data, ahead of pull data.

Each snoop queue entry owns the snoop data entry of the same index in ``dh_evict``. The
T3 outcome of a forwarding snoop carries its queue index, which ``dh_evict`` keeps in a
small per-bank queue until the line arrives from D3, three cycles later in the same bank
order. A queue entry, and with it one H2D Req credit, is freed only when its D2H Rsp has
been sent and its forwarded data, if any, has left on D2H Data (``evict_snp_data_done``).
A parked snoop keeps its entry. The snoop data entries therefore never overflow, and D2H
Data credits withheld by the host hold back H2D Req credits rather than the bank
pipelines.

Evictions and pulls
===================

An E or M victim leaves the cache in the same T2 that allocates its way: the tag row
takes the new line and the victim's data travels D3 to the eviction entry. The entry
sends CleanEvict or DirtyEvict and keeps the line until its GO and, where pulled, the
pull. A new miss to the line parks on the entry. Non-allocating writes keep their data
in a pull slot until WritePull or GO_WritePull. Because every entry and slot is held for
a host round trip, 16 entries carry 0.11 write-backs per cycle and 32 slots carry 0.22
non-allocating writes per cycle at a 144-cycle host. S victims are dropped without a
message, because a streaming load would otherwise need two D2H requests per fill.

The lines are kept in four stores behind ``dh_ram_1r1w``, one per bank, so that four
banks can write in one cycle and no bank pipeline ever stalls. Every store is indexed by
the 6-bit buffer index in the table below, and a line is written into its own bank's
store at the index given at T2. Each eviction entry, snoop data entry and pull slot
records the bank that wrote its line, and the D2H Data path reads only that store.

============ ============== ============================================
Buffer index Holder         Written by
============ ============== ============================================
0 to 15      eviction entry victim line, or the line read for it at D3
16 to 31     snoop data     line forwarded from the cache by a snoop
32 to 63     pull slot      write data and byte mask of a non-allocating write
============ ============== ============================================

D2H Data grants one message a cycle while credits last. The store is read in the cycle
after the grant while the message fields wait one stage beside it, and the message is
registered at the output, so the channel still carries one line per cycle. A pull slot
is freed in the cycle after its grant, when its line has been read.

The occupancy of each partition is kept in registers, one for eviction entries and one
for pull slots, updated by the allocations at T2 and by the frees. A pull slot cancelled
by GO-Err leaves the count in the cycle its line and cancel have both arrived. An offer
registered at T1 compares these counts with the partition's reserve and the shared
remainder, so no population count is taken. The banks with an op at T1 are ranked from a
rotating start, and a bank of rank r is offered a partition only while its headroom,
after this cycle's allocations, exceeds r. Four banks allocating in one cycle therefore
never take another partition's reserve.

Partitions and arbitration
==========================

Each port maps to a partition. A partition owns a way mask, a tracker reserve with a
cap on the shared pool, eviction-entry and pull-slot reserves, and opcode policies.
Partitions whose way masks lie in different way groups never share a data-RAM port,
which keeps a streaming partition off the hit latency of its neighbours.

Lookup pick
-----------

Each bank picks one lookup op per cycle. Every op a port presents competes in that
port's own turn: new requests, parked requests presented again, and the writes and
atomics a tracker performs for the port (replays). A port presents one request at a
time and puts its replay ahead of its new request, so no class of one port's
operations ranks ahead of another port. A port is ready in a bank when its request is
for that bank, the same-line interlock does not hold it, the way groups it reserves
are free, and it holds a credit permit or needs no credit. The ranks are given in the
table below.

==== ============================================ ========================================
Rank Candidate                                    Note
==== ============================================ ========================================
1    snoop                                        subject only to the same-line interlock
2    ready port with deficit left                 rotating from the bank's pointer
3    flush op                                     from the flush sequencer
4    ready port without deficit                   rotating from the bank's pointer
==== ============================================ ========================================

The pick is work-conserving. A ready port without deficit is served whenever no ready
port with deficit is in the bank, so a tracker's write never waits for another port's
credit. A flush never takes a slot a port is owed, yet it progresses in every round.

Deficit counters
----------------

Each port has one 10-bit signed deficit counter shared by the four banks, so the
weights hold across banks. A port has deficit left while its counter is above zero.
Every lookup slot a port takes is charged to its counter, including a slot taken
without deficit, which drives the counter below zero (it saturates at -256). The
counters are reloaded when no port that is ready, or held only by the interlock or its
way groups' data port, has deficit left. At a reload a counter at or below zero has the
port weight added (a weight of 0 counts as 1), and a port that borrowed slots gets that
many fewer in the following rounds. A counter above zero is set to the weight, so an idle
port cannot save up a burst. A port waiting for a tracker credit or for a return slot
does not hold the reload back, so credit-starved ports cannot freeze the shares of
other ports.

Tracker credits
---------------

``dh_arb`` takes a tracker credit for every new engine read, write or atomic at pick
(reserve first, then the pool) and gets it back from the outcome if the op did not
allocate. Replays take no credit. The free credits of a partition are its cap less its
held and just-taken credits, limited by its reserve room or a pool room of at least
four, because at most four credits are taken per cycle. Permits are granted as in the
table below.

========================================================= ====================================
Partition state                                           Ports permitted
========================================================= ====================================
at least as many free credits as waiting ports            every waiting port
fewer free credits than waiting ports                     the lowest-numbered waiting port with
                                                          credit deficit left
only pool credits below four left                         as above, in one partition per cycle,
                                                          chosen by a rotating start
no free credit                                            none; one tracker-full cycle counted
========================================================= ====================================

Each port has a second 10-bit signed counter, its credit deficit, which is decremented
by every credit take, including takes made while the partition has ample credits. The
counters of a partition are reloaded when none of its waiting ports has credit deficit
left, and the port weight is added to every counter. A counter saturates at twice the
weight, so a port that presented a replay or no request at the reload keeps the rest
of its share. Takes within a partition therefore follow the weights over time, and a
port that holds a permit also holds the lookup reload like a ready port.

The flush sequencer puts the flushed partition (every partition for flush-all) into
no-allocate mode, waits for the trackers that were live at the start, walks every set
and way, evicts the partition's lines and, for flush-all, sends CacheFlushed once the
eviction buffer is empty. Ports are never held.

Storage
=======

The storage of the default build is listed in the table below.

======================= ============================================ ==================================
Storage                 Organisation                                 Implementation
======================= ============================================ ==================================
Data array              4 banks x 2 groups x 256 lines x 576 bits    per group two fakeram7_256x256 and
                                                                     one fakeram_256x64 (24 macros)
Tag array               4 banks x 64 sets x 8 ways x (tag + owner)   per bank six fakeregfile_64x64
                                                                     (1R1W with write mask)
MESI, pending, RMW-busy 4 x 64 x (8 x 3 + 7) bits and busy bits      flops
and PLRU
Fill buffer             128 x 512 bits                               eight fakeregfile_128x64
Eviction, pull and      4 banks x 64 lines x (512 data + 64 byte     per bank nine fakeregfile_64x64
snoop data              mask)                                        (1R1W), behind ``dh_ram_1r1w``
Trackers, port tables                                                flops
======================= ============================================ ==================================

The tag array is 1R1W so that tag writes at T2 never collide with the lookups at I.

Pipeline model
==============

``dv/model/dh_pipe.m`` models one bank cycle by cycle: I, T1 and T2 of the lookup lane,
the read-modify-write queue up to D5, the fill lane to F2, two trackers, one eviction
entry, one set of three ways (way 0 in group 0, ways 1 and 2 in group 1), two ports and
one snoop. Port 0 allocates only in way 0 and port 1 only in ways 1 and 2, and hits are
served in any way. The model has exactly the stalls and bypasses of section 3: the
same-line interlock, RMW-busy victims, the group reservation with its retry, the fill
grant ahead of the lookup pick, and T2 decisions that see every earlier release. Each
port issues at most two requests (reads, partial writes and full writes) and the host
sends one snoop (SnpInv or SnpData), so the search is exhaustive over that budget.

It checks that a read or snoop never reads a line with a write in flight, that every
installed line holds the latest write once its writes have landed, that victims,
forwarded and written-back data are the latest, that each way group's RAM port has at
most one access per cycle, and that from every state all requests, the snoop and the
eviction can complete. The result is in the table below.

========== ==================================================== ================ =========
Run        Scope                                                States           Time
========== ==================================================== ================ =========
pipe       one bank as above, two requests per port, one snoop, 3,058,401,       94 s
           liveness                                             exhaustive
========== ==================================================== ================ =========

Each of the rules was removed from the model once to show that it is needed. The
counterexamples found are listed below, and each is a directed test.

==== ============================================================== ===========================
No.  Rule removed and failing case                                  Test
==== ============================================================== ===========================
P1   RMW-busy victims. Port 1 has a partial write to M line A in    ``victim_rmw_busy``
     way 0 before its D5; port 0 (one-way partition) misses on B
     and evicts A with the data read before the write lands.
P2   Same-line interlock. Two partial writes to one line a cycle    ``dr01_interlock``
     apart; the younger reads the RAM before the older's D5 and
     one byte is lost.
P3   Way-group retry. Port 0 (group 0) hits line B in way 2 in the  ``way_group_retry``
     cycle of the D5 of A in way 1; two accesses meet on group 1's
     RAM port.
P4   Fill against the reservation. A fill is granted for P+3 in a   ``way_group_retry``
     group whose port the D5 of an earlier partial write uses.
P5   Snoop park on a cacheable GO. A SnpInv after the GO-E of a     ``snoop_after_go_e``
     partial write is served between F2 and the replay, and the
     replay finds the line invalid.
P6   Pending bit kept until the write replay. Between F2 and the    ``write_fill_victim``
     replay the line is taken as a victim, and the replay finds
     it gone.
==== ============================================================== ===========================

A slip in the model itself was also found and corrected: its interlock first ignored the
op about to enter T2. The model leaves out more than one set, the tracker CAM and
eviction CAM timing before T2 (the model assumes the stated bypasses), credits, return
slots, ECC, atomics (represented by partial writes, which take the same path), flushes,
and GO-I and GO-Err, which the message model covers.
