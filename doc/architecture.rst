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

The units and the state they own are listed in the table below. Signals between units
follow the boundary rule of the physical design section.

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
``dh_h2drx``  H2D Rsp and H2D Data receive, matching to trackers and        input registers, protocol error backlog
              eviction entries, protocol checks, H2D credit return
``dh_snp``    16-entry snoop queue, per-line order, snoop slot of each      snoop queue, D2H Rsp credits
              bank, D2H Rsp
``dh_evict``  16 eviction entries, 32 write-pull slots, snoop data queue,   entries with address CAM, line storage
              D2H Data and its credits
``dh_amo``    AtomicStore, AtomicLoad, AtomicSwap, AtomicCompare ALU        pipeline registers
``dh_csr``    APB4 registers, counters, error logs, interrupt, flush        registers, counters, flush state
              sequencer
============= ============================================================= ==========================================

Engine ports
------------

``dh_port`` splits each burst into line segments, and each segment holds one entry of
the 32-entry outstanding table until its line request is done and its responses are
sent. A read segment is formed from AR, the first in the AR cycle and one more per
cycle for the following lines. A write segment is assembled from W beats into the
entry's line buffer and is presented only when its last beat is in. A write segment
joins the order of its line when its last beat is in, so a read never waits on a segment
that is still taking beats. An entry is presented to ``dh_arb`` when no entry formed
before it holds its line.

The outstanding table is divided into the parts given in the table below. Each part
works from the registered entries and from its own registers.

==================== ==================================================================
Module               Contents
==================== ==================================================================
``dh_port_table``    entry states, and the outcomes, wakes and completions that change
                     them
``dh_port_link``     entry allocation, same-line and same-ID order links, age matrix,
                     count of held line requests
``dh_port_slot``     return slot reserve, free slots, slot grants and completion credits
``dh_port_pick``     presentation pick, R line pick and B pick
==================== ==================================================================

Read data returns through the 4 return slots. One slot is kept in reserve for the
oldest segment that is owed on R and needs a slot, so the R channel always progresses.
A segment that needs no slot, such as an unsupported burst answered SLVERR, does not
take the reserve's place, because it can leave R without one.

At most three slots are taken in a cycle, one by each source in the table below. The
free slots are registered together with three pre-selected indices and the count of
free slots not lent to ``dh_mshr`` as credits, so a grant loads an index and never waits
for the slot another grant takes. The pick and the merge wake are granted a slot when
that count, less one for each earlier source that requests a slot, still holds the
reserve after the grant.

====================== ============================ ======================================
Source                 Slot taken                   Takes a slot
====================== ============================ ======================================
Presentation pick or   lowest free                  when an eligible entry needs a slot
bypassing new read
Completion from        highest free                 when its entry needs a slot, against a
``dh_mshr``                                         credit that ``dh_mshr`` holds
Merge wake             second lowest free when the  when its entry needs a slot
                       pick requests, else lowest
====================== ============================ ======================================

A read woken by a merge wake without a slot goes back to its port as a new request, and
the port reports it to ``dh_mshr`` (``port_mshr_back``). The merge wake keeps the
reserve even when the pick serves the oldest line in the same cycle, so it may wait a
cycle longer than the reserve alone requires.

A completion that needs a slot is sent by ``dh_mshr`` only against a return slot credit
that the port has granted ahead of time through the registered output
``port_mshr_cpl_credit``. The port takes every completion it is sent and has no ready
signal. Each credit sets one free slot aside, and the port keeps a copy of the credits
that ``dh_mshr`` holds. The fields of the credit output are given in the table below.

=================================== ======================================================
Field                               Meaning
=================================== ======================================================
``grant``                           one general credit, usable by any completion of the
                                    port
``recall``                          one unused general credit back, which takes effect
                                    only if a general credit is left after the use of the
                                    same cycle
``reserve_grant``, ``reserve_slot`` the reserve credit, usable only by the completion of
                                    entry ``reserve_slot``
``reserve_recall``                  the reserve credit back, unless it is used in the same
                                    cycle
=================================== ======================================================

``dh_mshr`` keeps a count of general credits (at most 3) and the reserve credit of each
port in flops. At F2 a completion that needs a slot uses the reserve credit when it names
the completion's entry and a general credit otherwise. With neither, a non-cacheable read
line is pushed back and a cacheable read is woken to be presented again.
Both sides see the use in the cycle of the completion and apply a recall by the same
rule, so the port's copy needs no acknowledge.

Only a primary read that its tracker still owns can be answered by a completion that
needs a slot. A merged request returns its partition credit in its T3 outcome, which
tells the port that it is not the primary. The reserve credit is granted to the oldest
owed line when it is such a read, and it then stands in for the reserve. General credits
are granted one per cycle for the other such reads while no entry waits for the pick.
Each grant leaves two slots to the pick, one for a new read that may bypass in the same
cycle, because the bypass must not reach the credit registers, and one for a read woken
later, because a recall takes two cycles and a snoop can wait on that read's tracker. A
general credit is recalled when an entry that waits for the pick finds no slot, or when
more are held than reads are owned. The reserve credit is recalled when its entry is no
longer owned or no longer owed next. A recalled slot is free for the pick two cycles
after the recall is decided.

The R line pick is made from registered state. An entry may start on R when it is
complete, the older line of its ID has left R through its order link, and it is not
waiting for wrapped beats. The oldest such entry starts when the R channel takes a line.
When none is ready, the entry named by this cycle's data completion starts instead and
sends its first beat from the completion data. The entry's fields are then chosen by the
slot compare of that completion, so the select lies on the path from the completion
input to the R registers. A completion from ``dh_mshr`` writes its line into the entry's
return slot, and the line starts from the slot one cycle later.

The port counts the line requests it holds. An accepted burst counts every entry it will
take from its address handshake on, one per line it touches and one more for the wrapped
beats of a WRAP read that starts inside a line. An unsupported burst and an exclusive
write take one entry each. An entry is freed only after the engine
has taken its last R beat and its B, because a beat or B that waits in the response
register still belongs to its line request. A burst answered on R (a read, or an atomic
that returns data) leaves the count entry by entry as they are freed. A burst answered by
B alone stays counted whole until its B has been taken, although the entries of its
later lines are freed as soon as they are done. Its first entry holds the burst's line
count, which is loaded with the B into the response register and subtracted in the cycle
after the B handshake. Either way the lines are released from registered values in the
cycle after the handshake, and the ready signals can rise one cycle later. With 32
counted, ``awready`` and ``arready`` are low.

The fields of a new burst that set its line count (AxBURST, AxLEN, AxSIZE and the line
offset) are registered at the address handshake. The count is summed from these registers
in the next cycle and joins the held count in that cycle, so no address input reaches an
adder of the count. The room flag that drives both ready signals must nevertheless account
for the new burst from the next cycle on, because the ready rows of the specification
allow no extra low cycle. It is therefore set in the handshake cycle from a split form of
the count, which is one plus a high part plus a carry part. The high part is AxLEN shifted
right by the line offset width less AxSIZE. The carry part (0 to 2) is the carry of the
low AxLEN bits into the high part when they are added to the start offset, plus the
wrapped line of a read. For each size both parts are fixed bit fields of AxLEN and the
offset, so the flag needs only a short carry and a compare of the high part with the room
less one, two or three. The three limits are taken from the room left after the cycle's
releases, which is summed from registered state.

When bursts arrive on AR and AW together, each is compared with half the room, rounded up,
and the flag may stay low for one cycle before the port is full. The bound checker asserts
that the summed count of every burst equals its split form, and that the flag is high
exactly when fewer than 32 line requests are held, except in the cycle after a pair of
bursts. The later lines of a burst accepted below 32 wait for free entries, and for a
write ``wready`` stays low meanwhile. A write takes the last free entry in the cycle after
it was refused one, because reads are held off in that cycle so that the two cannot take
the same entry.

An idle read is presented in the cycle after its AR handshake, because the new segment
bypasses the table into the presentation register. The first segment and the bypass are
still formed from the AR inputs in the handshake cycle, and only the line count waits for
the registered fields, so the idle read hit keeps its 10 cycles. The bypass takes the
lowest free return slot in that cycle, so the same-line compare of the AR address and the
burst error check reach the slot pool. The hold of the bypass is therefore taken from the
address compare alone, since the bypass checks the line request flag of the new read
itself, and the alignment check of the error decode masks the offset with shifted ones
rather than a decrement. Return slot grants to merge wakes and credits to ``dh_mshr`` do
not depend on the compare. A new read bypasses only in a cycle with no merge wake for the
port, and otherwise it waits in the table for the next pick.

A burst is split into one segment per line. The first segment of a read is formed from
the AR fields in the handshake cycle. It splits when AxLEN exceeds the beats that follow
the first beat in its line, a figure taken as the inverted line offset shifted right by
the size, so the split needs a compare and no subtract. The burst state holds AxLEN, the
first line, that figure and the beats of a whole line at the burst's size as they
arrive, and the first continuation derives its beat count and line from these registers
in the next cycle. The continuation takes no shift of its own, because synthesis would
share it with the shift of the AR decode and so place the AR inputs in front of the
continuation compare. The write queue holds AxLEN as the count of beats after the
current one, so an AW burst is queued without an increment. The line count of a burst
adds the line of its last beat, and the wrapped line of a read, within the sum of its
start offset and length, and it is taken only from registered fields. The count that a
write burst's first entry keeps for its B is summed again at the burst's first W beat
from the write queue, whose fields are then still as accepted.

The read split has one burst register, and ``arready`` is low while it holds a burst
with lines still to form. A second register would let the next AR be accepted earlier,
but its first segment could not be formed any sooner, because the table takes one new
read entry per cycle and the split takes it in every cycle up to its last line. The write
queue holds two bursts, the one taking W beats and one behind it, and ``awready`` is low
while the second is held. A deeper queue would not form write segments sooner either,
because W beats arrive in AW order. Ready on both channels until the port is full would
need a queue on each address channel for up to 31 bursts.

A WRAP burst that starts inside a line comes back to its first line with its last
beats. The port still forms one line request for that line.

* A write keeps the first line's entry filling while the other lines are issued in
  order. The wrapped beats are added to the same entry, which is then issued, so the
  first line is issued last.
* A read issues its first line first and keeps that line's return slot after its first
  beats are sent. The wrapped beats are sent from the slot by an entry that issues no
  line request and waits for the other lines in R order. From the first line's
  allocation until the wrapped beats leave, one slot stays reserved for the oldest
  line owed on R, and a second one while the first line has not yet taken its slot.
  No new AR is accepted until the first line's beats have been sent. The slot passes
  to the wrapped beats only after the handshake of the first line's last beat, so
  ``arready`` is low through that handshake and can rise one cycle later.

Bank pipeline
=============

Lanes and stages
----------------

Each bank has a lookup lane, which takes one operation per cycle, and a fill lane,
which installs lines returned by the host. P is the cycle in which ``dh_arb`` picks an
operation. An engine request or flush op is registered in R at least one cycle before
its pick, while snoops and fills go to P directly. The stages are given in the table
below.

====== ====== ================= ===============================================================
Stage  Cycle  Unit              Work
====== ====== ================= ===============================================================
R      P-1    ``dh_arb``        port and flush requests registered; partition map and way
                                groups registered
P      P      ``dh_arb``        pick (snoop, then owed ports, then flush, then other ports)
                                from registered requests, credit take, interlock and group
                                reservation check
I      P+1    ``dh_tag``,       tag register-file read address; tracker and eviction search
              ``dh_mshr``,      keys latched
              ``dh_evict``
T1     P+2    same              tag compare over 8 ways with the tag writes of the two ops
                                ahead patched in; state row read with the row, match and
                                busy ways of the op at T2 forwarded in; tracker and
                                eviction searches compared and reduced to one result each,
                                which is registered
T2     P+3    ``dh_tag``        decision from the registered search results, with bypass of
                                the op one ahead in the bank; state and PLRU written, tag
                                registered for its write at P+4; data RAM access issued;
                                full-line write hit written; allocations, merges and
                                evictions registered for the other units
T3     P+4    ``dh_mshr``,      tracker table, free list, request queue, eviction entries
              ``dh_evict``      and pull slots take the registered decision
D1     P+4    ``dh_data``       data RAM out, SECDED syndrome
D2     P+5    ``dh_data``       correction, atomic operand aligned
D3     P+6    ``dh_data``       line to port slot, eviction entry or snoop queue; ALU
D4     P+7    ``dh_data``       write bytes or atomic result merged, check bits encoded
D5     P+8    ``dh_data``       RAM write of a read-modify-write or atomic
====== ====== ================= ===============================================================

The fill lane is granted at P without using a lookup slot. F1 reads the fill buffer,
and at F2 (P+3) the line is written into its way group and its state is sent to
``dh_tag``. ``dh_tag`` registers the state update and applies it in the next cycle
(P+4) to the state row, the T1 read and the T2 decision of that cycle. Same-set
updates of both lanes are forwarded to the next T2 decisions.

The tag write decided at T2 is made from the ahead record in the next cycle, so the
write mask of the tag register file comes from flops. A tag read at I therefore misses
the writes of the ops at T2 and T3, and T1 patches both from the ahead records.

Decision records
----------------

``dh_tag`` registers the allocations, merges, eviction entries and eviction snoops
decided at T2 and presents them at T3 (``tag_mshr_alloc_t3``, ``tag_mshr_merge_t3``,
``tag_evict_alloc_t3``, ``tag_evict_snoop_t3``), in the cycle of ``tag_outcome_t3``. The
data RAM access (``tag_data_op_t2``) still leaves at T2. The search results that reach
T2 come from flops in ``dh_mshr`` and ``dh_evict`` and describe the tables at the start
of the T2 cycle, so they miss the decision of the op one ahead in the bank. Each bank
keeps that decision as its records and applies them to the search results, as given in
the table below.

============================= ==============================================================
Record of the op one ahead    Applied to the search result when it names the same line
                              or the entry found
============================= ==============================================================
new tracker                   tracker hit with its index and kind, no GO (state GoI), merge
                              accepted by tracker class and partition, not the own tracker
                              of a replay
snoop parked on a tracker     no merge accepted
merge into a tracker          a primary replay is not the last request of the tracker
new eviction entry            eviction hit with its index and state, no GO, no forward
eviction snoop                the snoop's final state, and forward done after a forward
============================= ==============================================================

A snoop park is recorded when a snoop leaves T2 as OutParkTrk. A CacheFlushed tracker
holds no line and is not applied.

Hazards
-------

Three mechanisms keep the lanes consistent, and the pipeline model checks all three.

* Same-line interlock. ``dh_arb`` does not pick an op, snoops included, while an older
  write or atomic of the bank will still write that line (from its pick to its D5). It
  keeps the addresses of its picks for 8 cycles. A fill needs no entry there, because
  its tracker holds the address in the tracker search up to and including F2, so an op
  on that line parks on the tracker until the state update is applied.
* RMW-busy ways. ``dh_tag`` marks a way from the T2 of a partial write or atomic until
  its D5. Such a way is never chosen as a victim and never flushed. The op that wanted
  it parks on the set (OutParkSet) and wakes on a tracker release in the bank or after
  a fixed wait. Without a release, the request is presented to ``dh_arb`` again 8
  cycles after the cycle of its OutParkSet outcome, or later when other requests of its
  port are presented first. The wait is counted by a 3-bit counter in the request's
  entry, loaded with the outcome. The write that made the way busy passed T2 before the
  parked request, so its D5 is long past when the request reaches T2 again.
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
OutParkSet        every allowed way pending, kept or RMW-busy; wait for a tracker release
                  in the bank or 8 cycles from the outcome; also a CLFlush whose line
                  is still valid or pending, which the flush sequencer retries
OutParkFlush      atomic in a partition in no-allocate mode, or new engine access to
                  the line of a flush by address; wait for ``csr_port_flush_done``
OutRetry          re-present at once, with both groups when flagged; also a read
                  replay that finds its line gone, which is re-presented as new
OutSnoopDone      snoop answer for ``dh_snp``
OutError          failed without side effects; the port answers SLVERR
================= ==================================================================

An atomic of a partition whose way mask is 0 that does not hit its line E or M gets
OutError, because no victim can ever be found for it and a set park would never end.
A new engine access (no replay) to the line held by a flush by address gets OutParkFlush
ahead of every other branch. The line is compared with the op at T1 against the
registered hold of ``dh_csr`` and reaches T2 as one flag, so the compare stays off the
tracker search path. Replays are never held, because the flush op parks on their
tracker and a held replay would leave both waiting.

A release made in cycle c is visible to every T2 decision from cycle c on, and the
release broadcasts are registered, so they reach a port no earlier than the outcome of
any decision that saw the resource live. A port compares a park outcome with the
releases of the same cycle, so no wake-up is lost.

Trackers
========

Life cycle
----------

A tracker is allocated at T2 from the offer of its bank. The free list presents two
candidates per bank from registers, and ``dh_tag`` takes the first one unless its own
allocation in the previous cycle took that index, in which case it takes the second. The
free list removes an index when the T3 record names it, so an index taken at T3 is never
offered again in the next cycle, and no index is offered to two banks. For a cacheable
miss the victim is chosen in the same decision (partition mask, invalid first, never
pending or RMW-busy), the tag is written with the new tag, owner partition and pending
bit, and an E or M victim is moved to an eviction entry. The request then leaves through the bank's request queue in allocation order.

Each bank holds up to two free indices and offers both. A held index taken at T3 is
replaced from the free list in the same cycle, so a bank that allocates in every cycle
always has a candidate that the op ahead of it did not take. When the free list is empty
and a credited request of one bank found no offer, every bank with no operation at T1, T2
or T3 returns one held index per cycle to the free list, and the starved bank is refilled
first. The T3 stage is included because the T3 record of an op can still name either
held index. A bank is starved when its credited request reaches T1 with no offer and
the free list does not refill it in that cycle, so the request is refused at T2. A
starved bank hands back nothing until its next credited request reaches T1, or until it
has held an index for 32 cycles without one. Its retried requests leave the pipeline
between attempts, and the index would otherwise go back before they return. A refused
request is presented again about 6 cycles after its outcome, so 32 cycles leave room for
the retry, while a bank whose ports no longer win a credit permit cannot keep the index
as other banks are refused. After the 32 cycles the bank hands back like any idle bank.
A request refilled in its T1 cycle finds its offer at T2 and leaves the bank unstarved.
An idle tracker is therefore never held back by a bank without requests, nor by a
starved bank for more than 32 cycles while a credited request of another bank finds no
offer.

GO and data are recorded by index as they arrive. A tracker with a cacheable GO and its
data (GO alone for RdOwnNoData) joins the bank's fill queue. At F2 the line is written
and its state set. What follows depends on the primary.

* Read without merged requests: the pending bit is cleared and the tracker freed with
  its address. When the port holds a return slot credit that the read can use (see
  Engine ports), the read is answered from the fill line in the same F2. Without one
  the way is marked kept for the read (see Kept lines) and the port is woken to
  re-present the read, which is then served as a hit from the kept line unless a snoop
  has taken it.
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

GO-I on an RdOwn or RdOwnNoData whose primary is a write does not end the write. At F2
the pending way is invalidated, the address is kept, and the port re-presents the write
as a replay. T2 takes a write-pull slot and allocates the same tracker again as WrInv
with the byte mask (partial line) or ItoMWr (full line), and the write data goes to the
pull slot as for a non-allocating write. The engine's B is OKAY once the pull and GO of
the re-issued request are done. An atomic answered with GO-I or GO-Err, and a write
answered with GO-Err, complete with SLVERR and change nothing.

Kept lines
----------

Each tag row holds a kept bit per way beside the pending bit, and each tag entry records
the port of the request that allocated the way (3 bits beside the tag and the owner
partition). A way is marked kept at the F2 of a read primary that is freed without a
usable return slot credit, and at the settle of a tracker whose read primary went back
to its port for want of a return slot, in both cases only while the way is still
pending and valid. A reserve settle leaves the pending bit to its primary, which holds
its slot, so it marks nothing. A kept line serves every hit like any valid line. Its
kept bit is cleared by:

* a read hit of the recorded port, which is the kept read itself, because a port has
  one request per line in flight;
* the line leaving the way (state I): a snoop, a flush, or a take described below.

A read of the recorded port that finds its kept line pending for another tracker (the
upgrade of another port's write or atomic) parks on that tracker (OutParkTrk) instead of
merging into it, so that its hit after the release clears the bit.

Each port reports to ``dh_tag`` from flops (``port_tag_head``): its oldest line owed on
R that needs a slot (the reserve head, as valid and table entry), whether that line
still waits for its data, and whether its R channel is held, which is a line valid on R
without a handshake in each of the last 1,024 cycles (``RHeldCycles``). ``dh_tag``
compares the op's port and slot with the report of its port at T1 and looks up the
report of each way's recorded port there, and registers both, so T2 reads flops.

A kept way is never a victim, except as follows.

* A way kept for a port whose R channel is held counts as not kept: it is an ordinary
  victim candidate, and its read may have to fetch its line again. An engine that holds
  R for good therefore blocks the misses of other ports of its set for at most about
  1,024 cycles.
* When every allowed way is pending or kept, and a way is kept for a port whose oldest
  line still waits for its data, the two ports may wait on each other through their
  return slots. The port's oldest read is then sent as RdCurr, without a way, and its
  oldest atomic takes such a kept way that is neither pending nor RMW-busy.
* When every allowed way is pending or kept and one of them is kept, an allocating
  write is sent without allocation, as a non-allocating write of its partition would
  be (WrInv with its byte mask, ItoMWr or WrCur for a full line), rather than wait.

Any other miss of such a set parks on the set and is presented again at a tracker
release of its bank or 8 cycles later, so a request that becomes its port's oldest
while parked takes the escape above within 8 cycles.

Secondary merges
----------------

A read, write or atomic that finds a live tracker at T2 joins the tracker's merge list
when the tracker accepts it, and parks on the tracker otherwise. The merge list holds
one bit per port, because a port keeps at most one request per line in flight. A merged
request leaves T2 as owned by the tracker, returns its partition credit at once and
waits in its port for a merge wake. The search result already holds the allocation,
merge and snoop park of the op two ahead in the bank. ``dh_tag`` applies the op one
ahead from its own T3 record, as for allocation. A tracker allocated by that op on the
line is found without a GO and accepts a merge by class and partition, and a tracker on
which that op parked a snoop accepts no merge.

A merge reaches the tracker table at T3. The tracker can complete in the cycle of the
merge decision and be picked from its fill queue in the next cycle, before the merge has
landed, so the merged flag that the fill lane reads includes the T3 merge records.

A tracker accepts a merge under the rules in the table below. In every case the request
must be of the tracker's partition and would itself allocate (AxCACHE allocating and a
partition not in no-allocate mode, or an atomic), and the tracker must still wait for
its host messages, with no snoop parked on it. Non-allocating requests and requests of
another partition park on the release.

=================== ======= ==================
Tracker             Reads   Writes and atomics
=================== ======= ==================
RdShared, RdAny     merge   park on release
RdOwn, RdOwnNoData  merge   merge
any other           park    park
=================== ======= ==================

Merged requests are woken only after the primary has passed T2, so a read merged into
an RdOwnNoData tracker always reads the line after the primary's write. The order is
kept as follows.

* At F2 a tracker with merged requests keeps the address and the pending bit whatever
  its primary. A read primary is then woken through the merge wake like any merged
  request, and its early credit is not taken.
* When the primary passes T2, a merge wake for the merged ports is queued. The ports
  re-present the merged requests as replays in their own turns, with no credit.
* A tracker with merged requests keeps the pending bit past its last replay. When the
  primary and every merged request have passed T2 or gone back to their ports, the
  tracker settles through the completion queue of the fill lane. Its F2 clears the
  pending bit of the installed line without changing the state
  (``fill_state_t.pending_only``), releases the address and returns the credit. Every
  merged read has therefore passed T2 as a hit before the line can be taken as a victim
  or snooped. The bit is not cleared at the last replay, because a read that is still
  to be woken can go back to its port instead of replaying.
* A woken read takes a return slot at the wake. A port with no slot sends it back as a
  new request and reports the back to ``dh_mshr``, so no tracker waits on an engine's R
  channel.

If a snoop was parked on the tracker when the primary passed T2, only the primary is
performed. The tracker settles at once, and the merged requests it still owns go back
to their ports as new requests at its release broadcast. The parked snoop is woken by
the same broadcast and takes the bank's next lookup slot ahead of them, so it is
answered before any of them is performed. A port matches the broadcast on both tracker
and line, because a queued broadcast can arrive after the index has been handed out
again.

A snoop that parks later waits neither for a read primary nor for merged requests that
are still to be woken.

* Read primary not yet past T2: the tracker settles as a reserve settle once the
  primary's wake has left and no back can follow, that is in the second cycle after the
  wake left or at the park if that is later. Its F2 releases the address and the credit
  but leaves the pending bit to the primary. The primary holds the return slot it took
  at its wake, so it is presented without waiting for its port's R channel, and its T2
  serves it from the pending way and clears the bit. The snoop, answered first from the
  way, leaves the bit set, and if it left the line I the primary clears the bit and goes
  back to its port as a new request. The primary owns the tracker until the release,
  and a decision made before the settle was seen can have kept the bit at the primary's
  T2. The settle then clears it, because that T2 is known before the settle's F1, which
  comes at least four cycles after the settle is decided.
* Merge wake still queued: the wake leaves as a retry wake, so the merged requests go
  back to their ports as new requests, and the tracker settles.
* Merged requests already woken: the snoop waits for their replays, which their ports
  present as urgent.

A snoop parked on a write or atomic primary waits for its replay, because the snoop
must see the write.

Merged requests also go back to their ports as new requests when the GO was I or Err
(the primary gets its single result) and when the primary write is re-issued after
GO-I. They are sent back through a merge wake with the retry flag. A tracker settled by
a back or a retry wake is released through the completion queue of the fill lane, which
carries its release broadcast and credit.

A tracker is not freed while a wake naming it is decided or queued, because the wake
would otherwise reach the next tracker given the same index. The re-issued write can be
answered before the retry wake queued at the RdOwn's F2 has left. Its F2 then delivers
the completion but keeps the tracker as served, in the same way as a non-cacheable read
with merged requests, and the retry wake settles it when it leaves. A wake that leaves
in the cycle of that F2 settles the tracker in the same cycle. Only a non-cacheable read
line can be pushed back at F2, when its port has granted no credit that it can use (see
Engine ports). Its data is discarded, the tracker is freed and a retry wake sends the
read back to its port as a new request. A cacheable read without such a credit is
woken to be presented again instead. Every other completion is delivered.

Merge wakes leave ``dh_mshr`` through one queue, one wake per cycle, as a broadcast
naming the tracker and the ports. Each tracker has at most one wake queued, and every
back of one cycle answers the same wake.

Tracker storage
---------------

Tracker state that every lookup lane compares or that changes every cycle is kept in
flops. Fields that only the fill lane or a request queue reads by index are copied at
allocation into RAMs behind ``dh_ram_1r1w``, one per bank, and read one cycle ahead.
The arrays are listed in the table below.

=================== ================ =====================================================
Array               Size             Reads by tracker index
=================== ================ =====================================================
tracker entry       128 x 67 flops   three completion candidates, four T3 replays, a back,
                                     the F2 wake, the wake queue head, the pull cancel, the
                                     urgent choice and the primary wake check, all without
                                     the line address
state and merge     128 x 25 flops   the same ports
fill skip           128 x 3 flops    fill lane at S0, the queue head granted
fill fields         4 x 128 x 69 RAM fill lane at S1, one bank per cycle
request queue       4 x 128 x 57 RAM one read per pop, the head is a register
fill buffer         128 x 512 RAM    fill lane at S1
=================== ================ =====================================================

The state includes a ``pulled`` bit, set by the pull that ``dh_h2drx`` delivers to a
write tracker and cleared at allocation. It is read only through the tracker status that
``dh_h2drx`` checks.

The address search compares the key with every tracker entry at T1, reduces the matching
entry to one result and registers it, so ``dh_tag`` reads the result from flops at T2.
The table changes that land at the end of T1 are patched in before the register. A GO of
that cycle and the allocation, merge and snoop park of the op two ahead are matched
against the tracker found. Releases, completions, settles and merge wakes are decided
inside ``dh_mshr`` through row selects and are too late for the reduce, so they are
registered as records and compared with the registered tracker index at T2.

A replay at T3 is matched to its tracker by the search result of the same operation at
T2, and its release takes the line address from the T3 outcome. An empty request queue
presents the T3 record of its bank as its head, so a request still leaves on D2H Req one
cycle after its allocation.

The free list, the completion queue and the merge wake queue take several writes per
cycle, packed into lanes behind their tail pointers. Every write they take from a T3
outcome, a GO, data, pull-done or back is decided through a row select of the tracker
table, so the decision is registered once before it reaches the queue. The table marks
the tracker idle, queued or held in the cycle of the decision. The release broadcast and
the credit of a replay free leave from the same register as the free, which keeps a
returned credit from arriving before its tracker can be offered. Completions that fill
the data RAM go to the fill queues without the extra cycle, so the tracker loop below
is unchanged.

Budget
------

The tracker loop, from credit take at P to the credit being usable again, must stay
within 154 cycles with a 144-cycle host when the tracker meets no contention, which lets
128 trackers carry up to 0.83 lines per cycle against the 0.8 target. Under streaming
the loop grows by the waits for lookups and return slots, and the measured rate is
0.807. The budget is split as in the table below.

=============================================== =========
Segment                                         Cycles
=============================================== =========
P to D2H Req send at T3 (I, T1, T2, T3)         4
host, D2H Req send to GO and data at the pins   144
H2D register, tracker flags and fill queue,     6
F1, F2 with release, credit counter
Total                                           154
=============================================== =========

The idle read hit takes AR handshake (cycle 0), port to arbiter (1), R (2), I (3),
T1 (4), T2 (5), D1 (6), D2 (7), D3 (8) and R valid (9), one cycle inside the 10-cycle
target.

Fill lane
---------

The fill lane takes one tracker per cycle at S0. Fills wait in four bank fill queues in
completion order, and one bank is requested per cycle in rotation, because the fill
buffer has one read port. Completions without a data RAM write and settles wait in the
completion queue, which takes S0 in a cycle without a fill grant. A bank is not
requested while its release queue holds more than three entries, and no fill is
requested once the completion queue has waited three cycles.

The admission is decided four cycles before the F2 release is pushed, and each of those
cycles can add a replay release of the same bank. A release queue admitted at three
entries can therefore reach its full depth of eight (three, four replay releases and the
fill's own), which ``dh_mshr_chk`` allows. It never overflows.

A snoop parked on a tracker is answered only after the tracker's F2, so a tracker with a
parked snoop does not wait in its bank queue. The table sets a parked bit when the T3
outcome parks a snoop on a tracker and a filled bit at the tracker's F2. In every cycle
the lowest tracker that is parked, waits for its fill and is not yet filled is copied
into the urgent entry, unless it is in the lane, already has the entry, or is the head
that the queue pick presents in that cycle. The choice reads flops only. From the next
cycle the urgent entry requests the lane for its bank and way group in place of the
queue pick until it is granted, and its credit is returned at F2 rather than at the
grant.

Each tracker records the bank and slot of its fill queue entry when the entry is pushed,
and a skip bit marks that entry once the tracker is copied into the urgent entry. A
granted queue entry is popped without effect when its tracker's skip bit is set or when
the tracker's record no longer names its slot. The second case is an entry left by an
earlier use of the index, which can still be queued after the index has been freed and
allocated again. The entry of the new use replaces the record and clears the skip bit,
so the new use can take the urgent entry as soon as a snoop parks on it and never waits
behind the earlier entry.

A read primary with merged requests normally keeps its tracker at F2 and is woken
through the merge wake. When a snoop has parked on the tracker by F1, a park at T3 in
the F1 cycle included, the tracker is instead freed at F2 as if it had no merged
requests. The primary is woken to re-present its read, and the merged requests go back
to their ports as new requests at the release broadcast, which also wakes the snoop.
The snoop would otherwise wait for the primary's replay and then for the settle through
the completion queue. The tracker's credit is then returned at F2, so a queue pick that
withheld the early credit of a read primary for its members counts as a late credit on
the lane that early and F2 credits share. A snoop that parks after F1 is served by a
reserve settle, as described under Secondary merges.

The F2 of a tracker with a parked snoop must follow within 24 cycles of the first cycle
in which the tracker is both parked and waiting for its fill, which leaves the rest of
the 40-cycle snoop answer to the snoop's own path. ``dh_mshr_chk`` asserts the bound in
every simulation, once from the table's parked bit and once from the unit's inputs (the
T3 park, a cacheable GO and the data, in any order and in the same cycle), and asserts
that a read primary parked by F1 is freed at that F2. The terms for a single parked
tracker are given in the table below. The grant is also refused in a cycle in which the
bank picks a snoop, and is not requested while replay releases hold the release queue of
the bank over three entries. Further parked trackers are taken one per granted cycle,
lowest index first. The bound is therefore a checked figure rather than a proved one.

=================================================================== =========
Term                                                                Cycles
=================================================================== =========
choice into the urgent entry                                        1
grant refused by the read-modify-write reservations of its group    5
grant (S0) to F2                                                    3
Total for one tracker without snoop picks or replay releases        9
=================================================================== =========

Snoops
======

``dh_snp`` queues up to 16 snoops and presents the oldest ready snoop of each bank on its
snoop slot. A snoop to a line with an
older snoop queued, in flight or parked waits, so one line's snoops are answered in
order. ``dh_arb`` gives the snoop slot priority over every other lookup op, subject only
to the same-line interlock, which delays it by at most one read-modify-write.

At T2 the snoop sees the tag state, the tracker CAM and the eviction CAM. A tracker with
a cacheable GO parks the snoop until its release. When the tracker's primary is a write
or atomic, the release comes from the primary's replay at T2, and that replay is woken as
urgent (see Lookup pick). A read tracker with a parked snoop is released without its
primary's replay, and a line left pending for that replay is answered from its way. A GO recorded by
``dh_h2drx`` is visible to the T2 decision of every snoop that reached the H2D Req input
in the same cycle or later, which meets the GO-before-snoop rule. An eviction entry
before its GO answers from its own state, takes the snoop's final state, forwards dirty data once
(``tag_evict_snoop_t3``) and marks its later pull data stale. Forwarded data from a cached line is read from the RAM at T2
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
a host round trip, 16 entries carry at most 0.11 write-backs per cycle and 32 slots at
most 0.22 non-allocating writes per cycle at a 144-cycle host. S victims are dropped without a
message, because a streaming load would otherwise need two D2H requests per fill.

``dh_h2drx`` finds a second pull of an eviction entry or a write tracker from the
``pulled`` bit of its status and drops it as ``ProtoPullIdle``. A clean entry takes no
pull after its GO, even while it still waits for its victim line, so a WritePull that
finds ``go_seen`` set and ``dirty`` clear in the entry status is dropped in the same way.
GO-Err ends a DirtyEvict and a write request while its entry or tracker is still live,
so a WritePull that finds ``go_err`` set in the status is dropped as ``ProtoPullIdle``
too, and a GO_WritePull that finds ``go_seen`` set is dropped as ``ProtoGoTwice``. The
status lags the outputs of ``dh_h2drx`` by one cycle, so the GO, GO-Err and pull that it
sent in the previous cycle are merged into these checks, which catches two messages in
adjacent cycles. The tracker's ``pulled`` and ``go_err`` bits are one-bit selects beside
``go_seen``, and the kind decode still sets the depth of the GO decision.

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

D2H Data grants one message a cycle while credits last. Each store has its own read
address register, loaded only by grants of its lines, so the grant logic drives a few
flops rather than every macro address pin. The store is read in the cycle after the
grant and the line comes out a cycle later. The message fields wait beside it and the
message is registered at the output, so it leaves three cycles after its grant and the
channel still carries one line per cycle. An eviction entry that has its GO is released,
and a pull slot freed, in the cycle after the grant of its data, when the store takes the
read index. The tracker of a pull slot is told of the pull in the cycle the message
leaves.

The eviction search is compared and reduced at T1 and registered. A GO or a release of
the T1 cycle and the T3 records of the op two ahead in the bank are applied to the
result before the register. Entries, pull slots and the snoop data queue take the T3
records. An entry named by a snoop record is not released in that cycle, because the
snoop may have been decided before a GO that has since landed, and write-back data
granted in that cycle is already marked stale.

The occupancy of each partition is kept in registers, one for eviction entries and one
for pull slots, updated by the T3 records and by the frees. A pull slot cancelled by
GO-Err leaves the count in the cycle its line and cancel have both arrived. An offer
registered at T1 compares these counts with the partition's reserve and the shared
remainder, so no population count is taken. A take at T2 reaches the counts only at its
T3, after the offers of the next cycle have been registered. The banks at T2 that may
take from a partition's headroom are therefore ranked first for that partition, together
with those that may take from another partition whose reserve may not cover the take.
The banks with an op at T1 follow from a rotating start, and a bank of rank r is offered
a partition only while its headroom exceeds r. Four banks allocating in each of two
cycles therefore never take another partition's reserve.

Each offer holds two candidates, and ``dh_tag`` takes candidate 0 unless its own record
of the previous cycle took that index. A bank is served only while its op at T1 can be
charged to a partition with headroom (a pull to the op's partition, an eviction to any
partition). It keeps the candidates that its T3 record did not take, in order, so the one
that its op at T2 may still take stays candidate 0. A second candidate is held only
behind an op at T2, because no other op can take candidate 0 before the next offer.
Banks that need new candidates take distinct free entries or slots in rotation order.
The candidates of banks with an op at T1 or T2 and the indices named by this cycle's T3
records stay out of the pool. An entry freed by a release is therefore offered to the
next op that reaches T2 in any bank, and no entry waits in a bank that has no op. A bank
refused only for its rank, whose op then does not allocate, raises ``evict_rel`` at T3
without an entry, so an op that parked for the credit is woken.

Partitions and arbitration
==========================

Each port maps to a partition. A partition owns a way mask, a tracker reserve with a
cap on the shared pool, eviction-entry and pull-slot reserves, and opcode policies.
Partitions whose way masks lie in different way groups never share a data-RAM port,
which keeps a streaming partition off the hit latency of its neighbours.

Request stage
-------------

``dh_arb`` registers every port request before it competes, so the pick starts from
flops and the ready to the port is a short path. Each port has a head, which competes
in the banks, a spare, which fills while the head waits, and an aside entry, which
only a replay or tracker write can take. The port is ready when the spare is empty,
except that a request needing a credit is refused while the head needs one and holds
no permit. A replay or tracker write accepted behind a head that waits for a credit
is swapped to the head in the next cycle, because the tracker it serves may hold the
credit the head needs.

A second credit request enters the spare only behind a head that holds a permit, but
the permit can be dropped afterwards (see Tracker credits), and the head then waits
with a credit request behind it. A replay or tracker write is then taken into the
aside entry and swapped to the head in the next cycle. The head it displaces waits in
the aside entry and returns to the head ahead of the spare, so the two credit requests
keep their order. A replay is therefore refused only while the stage already holds an
operation that needs no credit, which is picked without one. A pick empties the head,
and the aside entry, the spare or the request presented in the same cycle takes its
place, so a port can still issue one request per cycle. The flush sequencer's ops pass the same stage, where the credit rule never
applies because a flush op needs no credit. The partition map and the way masks are registered too, so a change
of either reaches the pick one cycle after it reaches ``dh_tag``.

An urgent replay (see Lookup pick) takes the head in the same way from any head that is
not urgent, whether or not that head waits for a credit. It is swapped from the spare,
or taken into the aside entry when the spare is full, and the head it displaces returns
ahead of the spare. It therefore never waits for the port's other requests to be picked
in their banks. An entry that becomes urgent while it is held moves in the same way. The
spare is not swapped while the aside entry is held, and then waits for the aside entry
to be picked.

Lookup pick
-----------

Each bank picks one lookup op per cycle. Every op a port presents competes in that
port's own turn: new requests, parked requests presented again, and the writes and
atomics a tracker performs for the port (replays). Only a port's head entry competes,
and a port puts its replay ahead of its new request, so no class of one port's
operations ranks ahead of another port. The exception is the urgent replay described
below. A port is ready in a bank when its head entry is for that bank, the same-line
interlock does not hold it, a new write or atomic does not yield its line to an older
head of another port or to a parked snoop (see below), the way groups it reserves are
free, and it holds a credit permit or needs no credit. The fill lane's request
arrives late in the cycle, so each bank forms one pick for every way group a fill may
take and one for no fill, and the fill request only selects among them. The ranks are
given in the table below.

==== ============================================ ========================================
Rank Candidate                                    Note
==== ============================================ ========================================
1    snoop                                        subject only to the same-line interlock
2    ready port with an urgent replay             rotating from the bank's pointer, which
                                                  it does not move
3    ready port with an owed kept head            oldest head first, the lower port on a
                                                  tie, without moving the pointer
4    ready port with deficit left                 rotating from the bank's pointer
5    flush op                                     from the flush sequencer
6    other ready port                             rotating from the bank's pointer
==== ============================================ ========================================

The pick is work-conserving outside the first cycle of a snoop that cannot go (see
below). Any other ready port is served whenever no ready port owed a lookup is in the
bank, so a tracker's write never waits for another port's credit. A
flush never takes a slot a port is owed, yet it progresses in every round.

The bank's pointer moves past a port that the same-line interlock holds, because other
ports are picked during the hold. At the release the port whose write made the hold
would then come first again and could take the line at every release until its deficit
is spent. A held port without deficit would also wait for the next reload, and for
more than one when it had borrowed slots. ``dh_arb`` therefore keeps the age of every
port's head entry, which is reset when the head is picked or the stage is empty, and a
kept flag per port. A new write or atomic head is kept from the cycle after the
interlock holds it, or after it yields as below, until it is picked. This includes a
hold by the port's own previous write, because the port may have borrowed slots while
that write was in flight and would otherwise wait for its debt to be paid back. A new
write or atomic is not presented to the banks while an older head of another port is
for the same line, holds its credit permit or needs none, and has deficit left or is
kept. A head that is neither holds no other port back, so a line
without contention is still shared by weight. Replays are never held back or kept in
this way.

A kept head is owed a lookup while its port has deficit left. A kept head that a reload
leaves without deficit is marked due, and it is owed one lookup until its pick whatever
its counter holds. This happens only to a port that owed at least its weight before the
reload. A due head holds the reload back like a port with deficit, and its pick is
charged as usual, so a port takes at most one slot per reload in this way and the next
reloads pay it back. A kept head that has no deficit and is not due ranks with the other
ready ports until the next reload.

Owed kept heads rank ahead of the other ports with deficit, oldest head first. A port
picks only its head, so a port whose head is older than a released write has taken no
slot since the release, and a port picked after the release has a newer head and ranks
behind the write. Their picks leave the pointer alone, so the ports with deficit keep
their rotation bound. Once a write has been held, every newer write of another port to
its line waits for it, so it meets at most one hold per other
writer of the line besides the write in flight when it reached the head. Between its
release and its pick each other port takes at most its weight in slots, either the rest
of its deficit, the one slot of a due head, or the one slot of an older kept head, so the
write is picked within one turn of its release.

A snoop parked on a tracker whose primary is a write or atomic is answered only after the
primary's replay has passed T2 and released the line. The F2 wake of such a tracker is
therefore marked urgent (``mshr_port_wake.urgent``) when a snoop is parked on it,
counting a park at T3 in the F2 cycle. A snoop that parks later makes the replay urgent
wherever the replay then is. The port registers each T3 snoop park and compares it in
the next cycle with the tracker of each entry the tracker owns and of each replay that
waits, is presented or is issued, so a park reaches the port's pick one cycle after T3.
``dh_arb`` compares it with its request stage and with the request presented in the T3
cycle. An owned entry keeps such a park in its urgent flag, which takes effect when the
entry is woken as a write or atomic replay by ``mshr_port_wake`` or as a replay by a
merge wake. A park in the cycle in which the wake arrives, which the F2 decision cannot
see, is therefore counted. So is a park on a tracker that holds merged requests or a read
primary for a merge wake, since the snoop waits for their replays. A read woken by
``mshr_port_wake`` is not made urgent by a park before its wake cycle, because its
tracker was freed at F2 and that release woke the snoop. A park in the wake cycle reaches
the port when the read already waits as a replay of that tracker, and it is then made
urgent as by any later park. ``dh_port_chk`` asserts that a write or atomic replay that
waits in the port while a snoop is parked on its tracker is urgent from the second cycle
after the park's T3 outcome. The port presents the urgent replay ahead of all its other
entries and withdraws a held request for it, the request stage moves it to the head,
and the bank picks it right after the snoop rank. The replay is charged to its port's deficit like any other pick but leaves
the rotation pointer where it was, so the port whose turn it took is still served next.
The flag is cleared by the replay's outcome, except that a replay sent back to try both
way groups stays urgent, and when the entry goes back to its port as a new request. A
write woken by the release itself, such as a partial write parked on the same tracker, is
not urgent and keeps its place behind the snoop. A write replay needs no return slot. An
atomic that returns data takes its return slot at its first pick and keeps it through its
parks, its tracker's fill and its replay until its line leaves on R, because the port
drops a slot on a park or an owned outcome only for a read. No slot or completion credit
therefore holds back an urgent replay, and ``dh_port_chk`` asserts that such an atomic
never lacks its slot.

A parked snoop is presented again only after its tracker's release, and a new write to
its line picked before then would renew the interlock and hold the snoop back a second
time. ``dh_arb`` therefore keeps the line of each snoop queue entry from a T3 outcome
of OutParkTrk until the snoop is picked again, and a new write or atomic to such a line
is not presented to the banks. Replays are not held, because the tracker that releases
the snoop may need them. A write woken by the release, or a new one, therefore follows
the snoop.

A snoop and a flush op both need the data ports of both way groups at P+3, which the
writes of partial writes and atomics at P+8 can keep reserved in every cycle when the
two groups alternate. Each bank therefore has two registered hold flags. The snoop
flag is set for the next cycle when a snoop clear of the same-line interlock is not
picked, and the flush flag when a flush op clear of the interlock is not picked. While
either flag is set, no partial write or atomic is picked in the bank, so no new P+8
reservation is made and the reservations drain within the five-cycle reservation
window. A write or atomic to the line of the snoop presented in the bank is held back as
well, from the cycle after the snoop reaches the bank until it is picked. Otherwise such
a write could be picked while the snoop waits for the data ports and renew the interlock
at every release. The line is compared from a registered copy of the presented snoop,
so the snoop input stays off the port pick. A snoop that was not presented in the cycle
before (by its snoop queue index) has no copy yet, and in that cycle the bank picks the
snoop or nothing. A snoop clear of the interlock therefore stays clear until it is
picked. A port held back in either way keeps its deficit and holds the reload back, as
a port held by its data port does. The bounds that follow are given in the table below,
asserted in ``dh_arb_bank_chk`` and proved with the bank pick.

============ ============================================================================
Op           Picked within
============ ============================================================================
snoop        6 cycles of reaching the bank while clear of the interlock
flush op     6 cycles in which the bank picks no snoop, no urgent replay and no port
             owed a slot, grants no fill and has no snoop in its first cycle, while
             clear of the interlock
owed kept    the first cycle in which the bank picks no snoop and no urgent replay and
head         no older owed kept head is ready
port with    ``NumPorts`` cycles in which the bank picks no snoop, no urgent replay and
deficit      no owed kept head and has no snoop in its first cycle, while it stays ready
============ ============================================================================

The flags are registered so that the interlock compare and the pick stay off the port
pick, where a flag adds one gate to each port's ready term.

Deficit counters
----------------

Each port has one 10-bit signed deficit counter shared by the four banks, so the weights
hold across banks. A port has deficit left while its counter is above zero. Every lookup
slot a port takes is charged to its counter, including a slot taken without deficit,
which drives the counter below zero (it saturates at -256). The counters are reloaded
when no port that is ready, or held only by the interlock or its way groups' data port,
has deficit left or a due kept head. At a reload a counter at or below zero has the
port weight added (a weight of 0 counts as 1), and a port that borrowed slots gets that
many fewer in the following rounds. A counter above zero is set to the weight, so an
idle port cannot save up a burst. A port waiting for a tracker credit or for a return
slot does not hold the reload back, so credit-starved ports cannot freeze the shares of
other ports.

Tracker credits
---------------

``dh_arb`` takes a tracker credit for every new engine read, write or atomic at pick
(reserve first, then the pool) and gets it back from the outcome if the op did not
allocate. Replays take no credit. Permits are registered, so each is judged one cycle
ahead from the credits the partition will have free then. These are its cap less its
held and just-taken credits and less one credit for every waiting port that holds a
permit in the current cycle, limited by its reserve room or a pool room of at least
four, because at most four credits are taken per cycle. A waiting port keeps its
permit until it is picked, so its credit stays set aside. A partition with more than
four ports grants every port a permit against a served count of four, so a kept permit
is dropped in any cycle that finds the partition's room, or the pool room of a partition
past its reserve, below the permits outstanding, and its port waits for a new grant. A
returned credit is counted
one cycle later. The use of the shared pool is registered as two half sums over the
partitions, the first including the takes of the cycle, so the pool room of a permit is
summed from registered terms in a single adder tree. Permits are granted as in the table below, where the served count of
a partition is its number of ports, at most four.

========================================================= ====================================
Partition state                                           Ports permitted
========================================================= ====================================
at least as many free credits as its served count         every port of the partition
fewer free credits than its served count                  the lowest-numbered waiting port with
                                                          credit deficit left
only pool credits below four left                         as above, in one partition per cycle,
                                                          chosen by a rotating start
no free credit                                            none; one tracker-full cycle counted
========================================================= ====================================

Each partition holds at most its reserve plus its pool cap, and the credits that all
partitions hold beyond their reserves never exceed the pool. Both limits are checked
by assertions in simulation and proved for two partitions.

A port waits for a credit while any entry of its request stage needs one, wherever the
entry sits, and for 8 cycles after its stage last held such an entry, its presented
request needed one or it reported one. The port reports (``port_req_t.credit_wait``)
that an entry of its table that could be presented now needs a credit, which covers the
cycles in which it presents its replays ahead of that entry. A replay at the head
therefore leaves the port's place in the credit order, its permit and its deficit as
they were, and so does a next credit request that waits a few cycles for a return
slot. A request that waits longer for a slot, for example behind an engine that holds
R, lets the hold run out, so the other ports never wait on that engine. The presented
request and the report enter the wait only through the hold counter, so the permit
logic starts from flops. A tracker-full cycle is counted from the stage entries and
presented requests of the cycle itself, without the hold.

Credits that come back together can give a partition that is short on average enough
free credits for every port for a cycle. A partition that counted a tracker-full cycle
within the last 16 cycles therefore grants the permits of the first row of the table
only to ports with credit deficit left, or to every port at a reload, so a port beyond
its share cannot take a credit in each such cycle without paying it back. A partition
that has not been short grants every port, so the ports of a partition with spare
credits are not held to their weights.

Each port has a second signed counter, its credit deficit, which is decremented by every
credit take, including takes made while the partition has ample credits. The counters
of a partition are reloaded when none of its waiting ports has credit deficit left, and
the port weight is added to every counter. A reload saturates at twice the weight, so a
port that had no credit request at the reload keeps the rest of its share. A take at
the floor of -256 is not charged. Takes within a partition therefore follow the weights
over time, and a port that holds a permit also holds the lookup reload like a ready
port.

A take whose op parks or is retried at T3 is given back one cycle after the outcome,
because the op takes a credit again when it is presented again, while hits and merges
stay charged. The refund restores exactly the charge of its take, whatever the counter
stands at. The outcome arrives a fixed 5 cycles after the take, so a 5-stage delay line
per port records whether each take was charged, and the refund of a take that fell on
the floor is dropped. A reload between a take and its refund therefore costs the port
nothing, and the refunds of the takes in flight can lift a counter by up to 5 above
twice the weight. The counter has 11 bits for the range -256 to 515.

The flush sequencer puts the flushed partition (every partition for flush-all) into
no-allocate mode, waits for the trackers that were live at the start, walks every set
and way, evicts the partition's lines and, for flush-all, sends CacheFlushed once the
eviction buffer is empty. Ports are never held. The empty flag counts eviction entries
and queued snoop data but not pull slots, which hold no cached line and stay busy while
engines keep writing beside the flush.

A flush by address holds its line (``csr_tag_flush_hold`` with ``csr_tag_flush_addr``)
from the command until the flush ends, so new engine accesses to it park and the line is
not fetched again between its eviction and the CLFlush GO. The hold falls together with
the no-allocate mode, one cycle ahead of the done pulse, so every access parked on it sees
the pulse after its outcome. The CLFlush op is refused while its line is valid or pending
in the bank, as well as while it has a tracker or an eviction entry.

A partition flush ends when the eviction entries that are live once its walk has settled
have been released. The entry status carries no partition, so entries of other
partitions that are live at that moment are waited for too, but entries allocated later
are not, and traffic beside the flush cannot hold it.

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
Tracker fields and      4 banks x 128 x (69 + 57) bits               per bank three fakeregfile_128x64,
host request queues                                                  behind ``dh_ram_1r1w``
Eviction, pull and      4 banks x 64 lines x (512 data + 64 byte     per bank nine fakeregfile_64x64
snoop data              mask)                                        (1R1W), behind ``dh_ram_1r1w``
Trackers, port tables                                                flops
======================= ============================================ ==================================

The tag array is 1R1W so that tag writes, made one cycle after T2, never collide with
the lookups at I.

Data array
----------

Each bank has one single-port RAM per way group, and each RAM row holds one line as a
576-bit code word. A line is placed as given in the table below, where ``set`` is
``paddr[7+SetWidth:8]`` and ``way`` the way that holds the line.

============== ==========================================================================
Item           Placement
============== ==========================================================================
Bank           ``paddr[7:6]``
Way group      ``way[2]`` (ways 0 to 3 in group 0, ways 4 to 7 in group 1)
RAM row        ``{set, way[1:0]}``, which is 0 to 255 at 128 KiB
Data bits      line byte ``k`` in code-word bits ``[8k+7:8k]``, so the line is bits
               ``[511:0]``
Check bits     code-word bits ``[575:512]``
Macro columns  bits ``[255:0]`` in the first fakeram7_256x256, ``[511:256]`` in the second
               and ``[575:512]`` in the fakeram_256x64
Macro row      ``row[7:0]`` addresses the macros. At 256 KiB the row has 9 bits and
               ``row[8]`` selects one of two rows of macros
============== ==========================================================================

The macros are used only in the ASAP7 flow. Simulation uses the behavioural model of
``dh_ram_sp``, one array entry per RAM row with the same bit order, and the testbench
flips code-word bits there.

The line is coded as eight SECDED (72,64) words, as given in the table below for word
``w`` (0 to 7).

================ ======================================================================
Part             Code-word bits
================ ======================================================================
Data bit ``i``   ``64w + i``, in line bytes ``8w`` to ``8w+7`` (``paddr[5:3]`` = ``w``)
Check bit ``j``  ``512 + 8w + j``
================ ======================================================================

The code is a Hsiao code. Each data bit has an 8-bit column, and check bit ``j`` is the
XOR of the data bits whose column has bit ``j`` set, so every check bit covers 26 data
bits. Data bits 0 to 55 take the 56 values of weight three in increasing order, and bits
56 to 63 take 0x1F rotated left by 0 to 7 places. The columns are listed in the table
below.

========== ==== ==== ==== ==== ==== ==== ==== ====
Data bits  +0   +1   +2   +3   +4   +5   +6   +7
========== ==== ==== ==== ==== ==== ==== ==== ====
0 to 7     0x07 0x0B 0x0D 0x0E 0x13 0x15 0x16 0x19
8 to 15    0x1A 0x1C 0x23 0x25 0x26 0x29 0x2A 0x2C
16 to 23   0x31 0x32 0x34 0x38 0x43 0x45 0x46 0x49
24 to 31   0x4A 0x4C 0x51 0x52 0x54 0x58 0x61 0x62
32 to 39   0x64 0x68 0x70 0x83 0x85 0x86 0x89 0x8A
40 to 47   0x8C 0x91 0x92 0x94 0x98 0xA1 0xA2 0xA4
48 to 55   0xA8 0xB0 0xC1 0xC2 0xC4 0xC8 0xD0 0xE0
56 to 63   0x1F 0x3E 0x7C 0xF8 0xF1 0xE3 0xC7 0x8F
========== ==== ==== ==== ==== ==== ==== ==== ====

The syndrome of a word is its stored check bits XOR the check bits computed from its
stored data. It is decoded as given in the table below.

========================================= ============================================
Syndrome                                  Result
========================================= ============================================
0                                         no error
the column of data bit ``i``              correctable, data bit ``i`` inverted
one bit ``j`` set                         correctable, error in check bit ``j``, data
                                          used as stored
any other value                           uncorrectable, data used as stored
========================================= ============================================

Every column has odd weight, so two flipped bits in one word always give a nonzero
syndrome of even weight and are reported as uncorrectable.

Pipeline model
==============

``dv/model/dh_pipe.m`` models one bank cycle by cycle. It holds the request stage of
each port, the pick with the fill grant, I, T1 and T2 of the lookup lane, the
read-modify-write queue up to D5, the fill lane from S0 to F2, two trackers with their
merge lists, the merge wake queue, the tracker credits of one partition, one eviction
entry and one set of three ways (way 0 in group 0, ways 1 and 2 in group 1). Two ports
issue reads, partial writes and full writes. Port 0 allocates only in way 0 and port 1
only in ways 1 and 2, and hits are served in any way. The host answers a tracker with GO
and data, GO-I or GO-Err, takes the eviction with its GO and pull, and sends SnpInv or
SnpData. Any event can come in any cycle, so each run is exhaustive over its budget of
requests, snoops and failed answers.

The model follows the RTL in the points below.

* Request stage. Each port has a head and a spare entry. A request that needs a credit
  is refused while the head needs one and holds no permit, and a replay accepted behind
  such a head is swapped to the head in the next cycle. A pick empties the head, which
  the spare or a new request refills in the same cycle.
* Credits. A credit is taken at I. It comes back from the T3 outcome of an op that did
  not allocate, from the release of a tracker, or at the fill grant of a read without
  merged requests, and is counted one cycle later. Permits are registered and judged
  one cycle ahead from the credits held, the takes at I and the waiting ports that
  already hold a permit.
* Pick. The snoop goes first, subject to the interlock and the data ports of both
  groups, and a fill is granted only when no snoop is picked. The port heads follow in
  round-robin order, with the same-line interlock and the way-group reservation.
  Completions and settles take the fill lane at S0 in a cycle without a fill grant.
* Merges. T2 applies the rules of section 4.2. It sees the allocations, merges, snoop
  parks and releases made ahead of the op and the GO of its own cycle. Merged requests
  are woken after their primary has passed T2, and go back to their ports on a snoop
  park, on GO-I or GO-Err, and when the primary write is re-issued after GO-I. A tracker
  with merged requests keeps its address and pending bit until its settle reaches F2.

The properties checked are listed in the table below.

=================================================================== ==========
Property                                                            Check
=================================================================== ==========
A read, replay or snoop never reads a line with a write in flight   assertion
Data read, forwarded, written back, taken as victim or supplied by  assertion
the host is the latest write
An installed line holds the latest write once its writes have       invariant
landed
One valid copy and one live tracker per line                        invariant
At most one access to each way group's RAM port per cycle           assertion
Every request is served exactly once, and a merged request only     assertion
after its primary
An owned request is held by its tracker as primary, in the merge    invariant
list, in a settle or in the merge wake being broadcast
At most one merge wake queued per tracker, and no credit returned   assertion
that was not taken
From every state all requests, the snoop and the eviction can       liveness
complete
=================================================================== ==========

The model is run in the four forms given in the table below (3 threads, each
exhaustive with the liveness check). The stage form gives the partition a cap of one
credit, so that a replay meets a head that waits for the credit its tracker holds.

=============== ============================================ ============== ==========
Run             Scope                                        States         Time
=============== ============================================ ============== ==========
pipe            one entry per port, two requests on port 0   1,397,122      169 s
                and one on port 1, one snoop
pipe_stage      two entries per port, two requests on port   82,501         17 s
                0 and one on port 1, one credit
pipe_fail       one entry per port, two requests on port 0   364,966        31 s
                and one on port 1, one GO-I or GO-Err
pipe_fail_snoop one request on each port, one snoop, one     425,367        46 s
                GO-I or GO-Err
=============== ============================================ ============== ==========

The times were measured on a machine running other jobs and vary between runs (pipe
took from 169 s to 248 s). Larger forms were tried once and are not run, with the
results in the table below.

============================================== ======= ===================================
Form                                           Threads Result
============================================== ======= ===================================
two entries and two requests on each port,     1       no error, 1,213,647 states, 413 s
one credit                                     3       stopped at the 300 s limit
one entry and two requests on each port, one   3       stopped after 341 s, 5.7 million
snoop                                                  states explored
two requests on port 0 and one on port 1, one  1       stopped after 227 s, 3.6 million
snoop, one GO-I or GO-Err                              states explored
============================================== ======= ===================================

Each of the rules below was removed from the model once to show that it is needed.
Rules P1 to P6 were first removed from an earlier form of the model, before the request
stage and the merges were added, and each was removed again from the present model, with
the results in the second table below. Rules P7 to P10 were removed from the present
model only. The last column names the directed test of the same case.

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
P7   Replay swap in the request stage. With one credit, port 0's    ``p7_replay_swap``
     partial write to A holds it while port 0's next request
     waits at the head for a credit. A's replay, accepted into the
     spare, never reaches the pick, and the liveness check fails.
P8   Merge wake after the primary's T2. A read merged into the      ``merge_nodata_read``
     RdOwn tracker of port 1's partial write is woken at the fill,
     the primary's replay is sent back to try both way groups, and
     the read passes T2 before the write.
P9   Writes merged only into RdOwn and RdOwnNoData. A partial       ``merge_park_rdshared``
     write merged into the RdShared tracker of a read finds the
     line in S at its replay.
P10  Early credit only without merged requests. The fill grant of   ``p10_merge_credit``
     a read with a merged request returns the credit that its
     settle returns again.
==== ============================================================== ===========================

Rules P1 to P6 were removed from the present model on a copy with the constants of the
form in the table below, each a small form that can reach the case. Every run used 3
threads and the checks of the default model. Compared with the pipe form, the forms
leave out the snoop (all but P5), a request of port 0 (P3 to P5, where P3 and P4 give
port 1 a second one instead), port 1 (P6) and full-line writes (P6), so each run shows
that the removal fails, not every way in which it fails. Each removal still gives a
counterexample. The trace length counts the clock cycles from reset, and the time is the
wall time of the verifier without its compile.

==== ============================================== ================================= ====== ====== ======
No.  Form                                           Counterexample                    Cycles States Time
==== ============================================== ================================= ====== ====== ======
P1   two requests on port 0 and one on port 1, no   victim data is not the latest     31     40,184 1.0 s
     snoop
P2   as for P1                                      write hits a line with an older   26     5,896  0.5 s
                                                    write in flight
P3   one request on port 0 and two on port 1, no    two data RAM accesses to one way  11     1,388  0.1 s
     snoop                                          group in one cycle
P4   as for P3                                      two data RAM accesses to one way  31     10,002 1.0 s
                                                    group in one cycle
P5   one request on each port, one snoop            replay finds its line gone        17     13,520 1.1 s
P6   two entries per port, two reads or partial     replay finds its line gone        15     657    0.2 s
     writes on port 0, none on port 1, no snoop
==== ============================================== ================================= ====== ====== ======

The counterexamples of P1, P4 and P5 are the cases of the first table. In that of P2 the
younger write is a full-line write of port 1, which reaches T2 while port 0's partial
write to the line waits for its D5, and the D5 would overwrite it. That of P3 is
shorter. Port 1's read of A is picked while A's fill is on its way to F2, which writes
way 0 and releases the tracker in the cycle the read reaches T2. The read then hits way 0
in group 0, which it did not reserve, in the cycle of the fill's write.

The P6 removal clears the pending bit of a write's line at F2. The replay check of the
model tests the pending bit itself, so for this run it tests the line's tag and state
instead. With full-line writes allowed, the removal fails sooner on the invariant of
installed lines (11 cycles, 534 states), because the line of an RdOwnNoData is installed
at F2 without data and is then seen as valid. Full-line writes were therefore left out
of the P6 run, which fails on the case of the first table. Port 0's partial write to A
fills way 0, and port 0's next partial write misses and takes way 0 as its victim before
the replay of A reaches T2.

To show that the new paths are reached, an assertion was placed once on each of them,
and each failed in its form: a merge, a merged write served, the settle after the last
merged request, the settle of a primary with a waiting snoop, the swap in the request
stage, the re-issue of a write after GO-I, and a failed primary with merged requests.

Two slips in the model itself were found and corrected. Its interlock first ignored the
op about to enter T2, and later the snoop's interlock check ignored the op picked in the
previous cycle. What the model leaves out is listed below.

* More than one set or bank, partitions, non-allocating requests, flushes, ECC, and the
  tracker and eviction CAM timing before T2, for which the model takes the stated
  bypasses.
* Atomics, which take the path of partial writes, RdAny, RdCurr and GO-M. A re-issued
  write is always answered with GO-I and its pull.
* Return slots and the R channel, which the fill model below checks. A woken read of
  this model never goes back to its port for want of a slot.
* Deficit counters. The pick rotates between the ports, and a permit short of the ample
  level goes to the lowest-numbered waiting port.
* The port's presentation register. A port offers a replay ahead of its new requests in
  every cycle, which its withdraw rule achieves in the RTL.
* Latencies where only the order matters. A release or tracker free takes effect at the
  decision that makes it, a merge wake is popped in the cycle after its decision and
  reaches the ports one cycle later, and the fill and completion queues are served
  lowest tracker first.

Fill model
----------

``dv/model/dh_fill.m`` checks the fill path of cacheable reads against the return slots
of the engine ports. It holds one set of a bank, shared by both ports, with one allowed
way (two in some runs), and two ports, each with two return slots and an R channel. A
line has at most one live tracker, so the state of a tracker is kept with its request.
Port 0 has three reads. Its youngest read lies in another set, so it is served as a hit
whenever it is presented and can wait in a slot without holding a way. Port 1 has two
reads and one write, and the host sends one SnpInv or SnpData to any line. Each request
has a line of its own, except in most runs of the shared form, where port 0's first two
reads and port 1's first read use one line. Every step is a single event: a presentation
with its T2 decision, a GO with data, an F2, a wake, a settle, an R transfer, a credit
grant or recall, or a snoop. The events interleave in any order, so a stall of the R
channel or of the host is an event that has not yet taken place, and each run is
exhaustive over every order of events.

The fill of a read without a usable credit is modelled in four forms, selected by the
constant ``Form``. The held form is described below. The block follows the shared form,
with a kept bit beside the pending bit and the escapes of section "Kept lines", of which
the model holds only the RdCurr of the oldest read.

* Return slots. A new read takes a slot at its pick and keeps it when it is served. It
  gives the slot back when it is owned or parks. The oldest read still owed on R may take
  the last free slot. Any other read may take one only while another stays free, unless
  the oldest already holds a slot or the reserve credit. R sends the served lines in
  request order, so a line waits in its slot behind the older lines of its port.
* Completion credits. The reserve credit is lent to the oldest owed line while it is
  owned and before its fill. A general credit is lent for another owned read while no
  read waits for the pick and the reserve stays free, and it is recalled when a waiting
  read finds no slot or no read needs it. A lent credit holds one free slot.
* Read fill. At F2 the line is installed in S. When the reserve credit names the read,
  or a general credit is held, the read is answered from the fill line, the pending bit
  is cleared and the tracker freed. Otherwise the tracker is held with the line pending
  and the primary is woken. At the wake the read takes a slot if the slot rule allows it
  and is presented again as a replay. Without a slot it goes back to its port as a new
  request and reports the back. The tracker settles, clearing the pending bit and
  freeing itself, once the replay has passed T2 or the read has gone back.
* Snoops. A snoop that finds a tracker with its GO parks on it. A snoop parked on a held
  tracker releases it as soon as the primary's wake has left. When the primary then
  holds its slot, this reserve settle leaves the pending bit to the primary, and the
  snoop is answered from the pending way. The primary's replay is served from the way,
  or goes back to its port as a new request when the snoop left the line I, and clears
  the bit. When the primary went back, the tracker settles as usual.
* Writes. A write keeps the pending bit from its fill to its replay, which needs no slot.

The shared form has the same return slots, credits and writes. It differs in the read
fill and adds two escapes, as described below.

* Read fill. At an F2 without a usable credit the line is installed in S and kept
  pending, the tracker is freed and the read is woken. The read waits in its port until
  the slot rule gives it a slot, and is then presented, served from the kept way, and
  clears the pending bit. It never goes back for want of a slot. When a snoop has left
  the line I, the read goes back to its port as a new request instead.
* Hits on a kept line. A read that hits a valid kept line is served from it as a hit and
  leaves the pending bit set. A write waits for the bit.
* RdCurr. The oldest read owed on R is performed as RdCurr, without a way or a cache
  state, when it misses with every way pending or finds its line kept in I. It keeps
  the slot taken at its pick, and its data goes to that slot. A snoop does not park on
  it because it receives no GO. Another request to its line waits until its data has
  arrived. A read parked on the set is woken when it becomes the oldest read owed on R
  of its port, so that it is presented again and can take this escape.
* Snoops. A kept line has no tracker, so a snoop acts on it at once.

The properties checked are listed in the table below.

=================================================================== ==============
Property                                                            Check
=================================================================== ==============
Every request is answered exactly once                              assertion
A line installed for a read leaves before the read is served only   assertion
by a snoop, or after the read went back for want of a slot
In the shared form, a kept line stays valid in its way until its     invariant
read is served or a snoop invalidates it
In the shared form, a read goes back to its port only after a snoop  assertion
A replay finds its line pending in its way, and a kept line found   assertion
I was invalidated by a snoop
A port never uses more return slots than it has                     assertion
A pending way belongs to a live tracker or to a woken read          invariant
An owned, parked or RdCurr request has a live tracker               invariant
The reserve credit names the oldest owed line before its fill       invariant
Some event can take place until every request is answered           deadlock check
From every state every request and the snoop can be answered        liveness
The paths listed above are reached                                  cover
=================================================================== ==============

A cover that is not reached fails the run. Every run reaches the reserve and general
credits at a fill, a line kept for a read without a slot, a kept line invalidated by a
snoop and a snoop parked on a write before its replay. The runs of the held form also
reach a back at the wake, a snoop parked on a held tracker and a reserve settle. Those
of the shared form reach the RdCurr escape, a RdCurr past its line kept in I, and a read
served from another read's kept line. The last is covered by a state in which that
presentation can take place, which the search then explores. A run drops the covers of
the paths that its form or its size cannot reach.

The liveness check asks that completion can be reached from every state. That is what an
R channel and a host that may stall, but not for ever, provide. It does not show that
every fair schedule completes.

The held and shared forms are run in the sizes given in the table below (3 threads,
each exhaustive with the liveness check and deadlock detection). In the set size all
three reads of port 0 lie in the set, and the held run drops the cover of the back,
which that size cannot reach. A read lacks a slot at its wake only when a younger line
of its port waits in a slot, and with a single way no other read of the port can be
served while the woken read holds the way. In the apart size every request has a line
of its own, and the run drops the covers of a hit on another read's kept line and of a
RdCurr past a line kept in I. Only the write run has the cover of a write parked on a
kept line, and in that run the write also uses the shared line.

==================== ==================================================== ========== ====== ========
Run                  Scope                                                States     Time   Result
==================== ==================================================== ========== ====== ========
fill                 held, one way, three reads on port 0 (one in         136,933    42 s   no error
                     another set), two reads and the write on port 1,
                     one snoop
fill_three           as fill with three reads on port 1                   423,655    110 s  no error
fill_ways            as fill with two ways                                1,268,113  295 s  no error
fill_set             as fill with all of port 0's reads in the set        264,260    64 s   no error
fill_shared          shared, as fill with three reads on one line         73,930     40 s   no error
fill_shared_three    as fill_shared with three reads on port 1            276,160    130 s  no error
fill_shared_ways     as fill_shared with two ways                         252,703    82 s   no error
fill_shared_set      as fill_shared with all of port 0's reads in the set 171,055    37 s   no error
fill_shared_four     as fill_shared with four reads on port 0 (one in     252,943    97 s   no error
                     another set)
fill_shared_four_set as fill_shared_four with all of port 0's reads in    494,886    176 s  no error
                     the set
fill_shared_snoops   as fill_shared_ways with two snoops                  704,343    201 s  no error
fill_shared_slots    as fill_shared_ways with three slots per port        299,645    81 s   no error
fill_shared_write    as fill_shared_ways with the write on the shared     96,880     26 s   no error
                     line
fill_shared_apart    as fill_shared with a line for every request         137,262    37 s   no error
==================== ==================================================== ========== ====== ========

The times are from runs on a machine shared with other jobs. The shared form with two
ways and three reads on port 1 takes longer than the time limit of a run and is not
run.

The kept and free forms are run on copies of the held runs' model, on one thread, so
that each counterexample is a shortest one. So is the shared form with one of two rules
removed, the RdCurr past a line kept in I (constant ``CurrInvalid``) and the wake of a
read that becomes the oldest (constant ``WakeOldest``). The results are given in the
table below.

================ ================================================= ====================== ====== ======= ======
Run              Form                                              Counterexample         Events States  Time
================ ================================================= ====================== ====== ======= ======
fill_kept        tracker freed at F2 and the line kept pending for deadlock               10     28,523  2 s
                 the read, which takes a slot when it is presented
                 again
fill_free        tracker freed and the pending bit cleared at F2,  kept line taken before 4      771     < 1 s
                 the read woken to be presented again              its read is served
fill_shared_park shared, with the oldest read parked on the set    deadlock               10     28,521  4 s
                 when it finds its line kept in I
fill_shared_wake shared with four reads on port 0, and a read      deadlock               16     228,881 35 s
                 parked on the set left parked when it becomes
                 the oldest
================ ================================================= ====================== ====== ======= ======

The deadlock of the kept form runs as follows. Port 0's read 1 misses and takes way 0.
Port 0's read 2, of the other set, is served into the general slot and waits on R behind
read 0. At the F2 of read 1 the port holds no credit that read 1 can use, because the
reserve credit goes only to read 0, which is not owned. The tracker is freed and way 0
is kept for read 1, which may not take the last slot while read 0 needs it. Read 0 then
parks on the set, and so do port 1's requests. The snoop of the trace finds its line
absent and changes nothing. Read 1 waits for a slot, the slot waits on R for read 0, and
read 0 waits for way 0. The held form breaks this circle at the wake, where read 1 goes
back for want of a slot and its settle frees the way.

The free form fails when port 0's read 1 takes way 0 as its victim after the F2 of
read 0 and before read 0 is presented again. Read 0 held no credit at its F2, because the
reserve credit had not yet been lent. Such a take is the cause of the livelock of reads
of one set whose lines are taken by each other's misses.

The deadlock of the shared form without the RdCurr past a line kept in I starts as that
of the kept form. Port 0's read 1 takes way 0, read 2 is served into a slot behind
read 0, and way 0 is kept for read 1 at its F2. An SnpInv to that line, which read 0
shares, then leaves the kept line I. Read 0 finds its line in a pending way in I, which
is neither a hit on a kept line nor a miss with every way pending, so it parks on the
set, and so do port 1's requests. Read 1 waits for the last slot, which is left to
read 0, the slot waits on R for read 0, and read 0 waits for the pending bit that
read 1 clears at its presentation. A RdCurr of read 0 breaks this circle.

The second deadlock of the shared form needs four reads on port 0, the youngest in the
other set. Port 0's read 0 fills way 0, is kept, and is then presented and served,
which clears the pending bit. Port 0's read 2 takes way 0 and is kept at its F2. Read 1 misses while read 0 is still
owed on R, so it is not the oldest and parks on the set, and read 3, of the other set,
is served into a slot. R then sends read 0, and read 1 becomes the oldest while parked.
Read 2 waits for the last slot, which is left to read 1, the slot waits on R for
read 1, and read 1 waits for a wake of the set that only read 2 can give. The wake of
read 1 when it becomes the oldest lets it go as RdCurr.

In the forms checked, the kept form deadlocks only when a younger read of a port can wait
in a slot without a way of the set, as the read of another set does here. With every
read of both ports in the set it did not deadlock, with one way (176,303 states) or two
(1,570,780 states). Two rules of the held form were also removed once from a copy of the
fill form, each giving the counterexample in the table below (one thread).

================================================================ ====================== ====== ======
Rule removed                                                     Counterexample         Events States
================================================================ ====================== ====== ======
Back at the wake. A woken read without a slot waits at the wake  deadlock               10     31,859
instead of going back to its port.
Pending bit left to the primary. The reserve settle clears the   kept line taken before 8      10,724
pending bit of the woken read.                                   its read is served
================================================================ ====================== ====== ======

What the fill model leaves out is listed below.

* Merged requests, GO-E for reads, GO-I, GO-Err, atomics and flushes.
* Cycle timing. A T2 decision takes effect at the presentation, and the reserve settle
  follows the park in one event once the primary's wake has left. A park on the set and
  an R transfer are separate events, so a read that becomes the oldest in the cycle of
  its park is always woken.
* Data values, the same-line interlock, way groups and the tracker and partition credits,
  which the pipeline model checks. The only interlock modelled is that a request to the
  line of a RdCurr waits for its data. A dirty victim is written back at once.
* In the shared form, bursts, merged requests woken when the tracker is freed at F2, a
  GO-I or GO-Err at the F2 of a read that would be kept, a flush of a kept line, and the
  tracker credit that a RdCurr needs. Every way counts as allowed in the RdCurr test.
  A write that misses while every way is kept parks on the set, and the requests of a
  port are presented in any order, so a write or atomic waiting for a kept way never
  holds up a read of its port.
* The credit timing of the port. Credits are granted and recalled in any order, not one
  per cycle, and the two slots that a general grant leaves to the pick are not kept.
* Later arrival. Every request is waiting at reset and can be presented in any order, so
  a read that has not yet been presented counts as waiting for the pick and holds off
  general credits.

Reset
=====

The reset input is synchronized by ``dh_rst_sync``, two flops cleared asynchronously by
``rst_n``. The second flop clears one ``dh_rst_stage`` flop per unit instance in
``dh_top``, and each stage flop is the reset of its unit, so the release reaches the
reset tree of a unit from one flop on a timed path. Assertion stays asynchronous
throughout. The stage flops carry ``keep`` so that synthesis does not merge them.

The steps after the rise of ``rst_n`` are given in the table below. Edge 0 is the first
rising edge of ``clk`` at which ``rst_n`` is high.

====== ==================================================================
Edge   Step
====== ==================================================================
0      first flop of ``dh_rst_sync`` set
1      second flop of ``dh_rst_sync`` set, the stage flops released
2      stage flops set, every unit released
3      first edge at which the unit flops load, the ready and credit
       return flags set
4      an APB transfer, an AR or AW presented from the rise taken, the
       first H2D credit return seen by the host
====== ==================================================================

Physical design
===============

The block is laid out in ASAP7 unit by unit with the stock OpenROAD flow, and each unit
is the top of its own run. Every run takes the same flow setup and the same
constraints. The whole block at the default size is not placed and routed, because a
layout of about 60,000 ASAP7 cells already takes 18 GB and the default build holds more
than a million cells.

Constraints
-----------

The constraints of every run are listed in the table below.

================== ==========================================================
Item               Value
================== ==========================================================
Clock              ``clk``, 1739 ps (575 MHz)
Input delay        522 ps maximum and 0 ps minimum (30% and 0% of the period)
Output delay       522 ps maximum and 0 ps minimum (30% and 0% of the period)
Setup corner       WC (SS libraries)
Hold corner        BC (FF libraries)
Core utilization   35%, except 10% for ``dh_h2drx``
Placement density  0.55
Macro halo         2 um
================== ==========================================================

The minimum input delay is 0 because the hold check of a path between two units
belongs to the capturing unit. Each unit closes the hold of its inputs on its own
against a driver that may change right at the clock edge, and the driving unit promises
no minimum at its outputs and keeps its whole output budget for setup. The two halves
of a path then assume nothing between them that neither unit provides. ``make
top-timing`` checks hold across the unit boundaries on the assembled netlist at the FF
corner, with an ideal clock and without the hold buffers of the unit layouts. The
clock latency differences between the separately built clock trees are not checked,
because they need a layout of the whole design, which is not made.

At ``dh_top`` the reset input ``rst_n`` reaches only the two flops of the reset
synchronizer and is a false path. In a unit run ``rst_n`` is the output of the unit's
reset stage flop (see Reset) and is timed as an input with the port delays, so the
recovery and removal checks of the unit's reset tree are made. The tree is buffered
from placement on, so the floorplan runs see only the input delay of ``rst_n``, and the
routed units give the slack of the buffered tree. ``make top-timing`` reports the
recovery and removal slack of each unit on the assembled netlist, where the reset net
of a unit is still one unbuffered net.

Hold is repaired by the flow over both corners after clock tree synthesis and again
after global route. The final slacks are taken after detailed route, with the
parasitics extracted in the final report of the flow. A routed unit passes when neither
corner has a negative setup or hold slack and detailed route leaves no DRC violation.

Unit boundaries
---------------

Each unit run assumes that its inputs arrive at 30% of the period and that its outputs
are needed at 70%, so two units that each use more than that on one path both pass on
their own while the path between them fails. The units therefore keep to one rule. A
unit output is driven by a flop, by a RAM read port or by shallow logic on the unit's own
flops (a valid bit gated by a bank or port compare, a 2:1 mux), so it is valid by 30% of
the period, and the receiving unit may then use the remaining 70% before a flop or a RAM
pin. A new output is registered, and a decision that needs another unit's output is
prepared a cycle ahead from registered state wherever the protocol allows it.

The exchanges that once crossed a boundary with deep logic on both sides are
registered as given in the table below.

====================================== ==========================================================
Exchange                               Registered form
====================================== ==========================================================
tracker and eviction search            ``dh_mshr`` and ``dh_evict`` compare and reduce at T1 and
(``mshr_tag_lookup_t2``,               register the result, so ``dh_tag`` takes it from flops at
``mshr_tag_member_t2``,                T2
``evict_tag_lookup_t2``)
GO of ``h2drx_mshr_go``                recorded in the tracker table and patched into the T1
                                       search, never passed to a unit output in its own cycle
T2 decision (``tag_mshr_alloc_t3``,    registered in ``dh_tag`` and taken by the tracker table,
``tag_mshr_merge_t3``,                 free list, request queue, eviction entries and pull slots
``tag_evict_alloc_t3``,                at T3
``tag_evict_snoop_t3``)
tracker, eviction and pull offers      two indices per bank chosen a cycle ahead from registered
                                       free state; T2 takes the first one that the bank did not
                                       take in the previous cycle
completion into the tracker release    return-slot credits granted by each port ahead of time
(``port_mshr_cpl_credit``)             from registered state; a completion is delivered at F2
                                       with no ready
engine AR and AW inputs                the line count is summed from the fields registered at the
                                       handshake, and the room flag is set from a split form of
                                       the count that needs no wide add
====================================== ==========================================================

The search results describe the tables as they stand at the start of T2. A table change
that lands at the end of T1 (a GO, a release, a wake, or an allocation, merge or snoop
park of the op two ahead in the bank, whose T3 records arrive in that cycle) is patched
into the result before it is registered. The changes of the op one ahead, which is at T3
while the op is at T2, are applied by ``dh_tag`` from its own T3 records. Releases,
completions, settles and merge wakes decided inside ``dh_mshr`` at T1 instead gate the
registered result at T2 through compares with registered records of them, which is
shallow logic on the unit's own flops.

A GO is registered in ``dh_h2drx`` and reaches ``dh_mshr`` one cycle after the H2D Rsp
input. It is patched into the T1 search of that cycle and is in the table from the next
cycle. A snoop takes the stages in the table below, so it reaches T1 no earlier than four
cycles after the H2D Req input, and a GO that arrived at the input in the same cycle as
the snoop, or earlier, is in the T1 search of that snoop with three cycles to spare.

======= ========== ===========================================================
Cycle   Unit       Snoop step
======= ========== ===========================================================
s       ``dh_snp`` H2D Req input, snoop queue entry written
s+1     ``dh_snp`` queue pick, presentation registered
s+2     ``dh_arb`` P, snoop picked from the registered presentation
s+3     ``dh_tag`` I
s+4     ``dh_tag`` T1, tracker search compared and reduced
s+5     ``dh_tag`` T2, decision from the registered search result
======= ========== ===========================================================

A snoop that waits behind an older snoop to the same line, or for the lookup slot of its
bank, is picked later. ``dh_mshr_chk`` asserts that a GO which reached ``dh_mshr`` in
the T1 cycle of an operation or earlier is in the T2 result of that operation, and a
directed test sends a GO and a snoop to one line in the same cycle and in each of the
next three cycles.

The paths in the table below are the remaining exceptions. They are same-cycle exchanges
that the pipeline relies on, and each one crosses a boundary with logic on both sides.
The last column gives the share of the period by which the driving unit must produce the
signal, and the receiving unit has the rest. The unit runs apply 30% on every port, so
these paths are checked as a whole only by the whole-design timing run
(``make top-timing``).

====================================== ============================================= ==========
Path                                   Logic on each side                            Driver by
====================================== ============================================= ==========
``tag_data_op_t2``                     T2 decision, then the data RAM pins           75%
``arb_port_req_ready``                 credit need of the presented request, then    30%
                                       the port's presentation pick
``arb_snp_ready``,                     snoop interlock compare, then the snoop       55%
``arb_mshr_fill_grant``                queue pick or the fill lane rotation
``d2h_mshr_req_ready``,                rotation over the five request sources, then  40%
``d2h_evict_req_ready``                a queue pop
``mshr_d2h_req_valid``,                T3 record of ``dh_tag`` through the head mux   15%
``mshr_d2h_req``                       of an empty request queue, then the rotation
                                       of ``dh_d2hreq``
====================================== ============================================= ==========

Inside ``dh_data`` the operands and results of ``dh_amo`` cross in both directions with
deep logic on each side, and they are timed whole in the ``dh_data`` run.

Units
-----

The stage that each unit is taken to is given in the table below.

============= ===============================
Unit          Layout
============= ===============================
``dh_d2hreq`` detailed route
``dh_h2drx``  detailed route
``dh_amo``    detailed route
``dh_snp``    detailed route
``dh_csr``    detailed route
``dh_evict``  floorplan with timing repair
``dh_tag``    floorplan with timing repair
``dh_port``   floorplan with timing repair
``dh_arb``    floorplan with timing repair
``dh_data``   floorplan with timing repair
``dh_mshr``   floorplan with timing repair
============= ===============================

The units of 45,000 cells and more (``dh_evict``, ``dh_tag``, ``dh_port``, ``dh_arb``,
``dh_data`` and ``dh_mshr``) are timed at floorplan only, because a route takes about an
hour per 30,000 cells and a large share of the memory of a build machine. ``dh_snp``
and ``dh_csr`` have not been routed.

``dh_h2drx`` takes the H2D Rsp and H2D Data channels and the status of every tracker
and eviction entry, 2,224 pins on about 560 um2 of cells. At 35% its edge holds about
1,500 pin slots, so its core is sized for the pins at 10%, which gives 3,136 slots.

Synthesis
---------

Whole-design synthesis keeps each unit instance of ``dh_top`` as a module of its own
and flattens the logic below it, so that cells, flops and macros are reported per
instance. A testbench build is synthesized with the overrides of the testbench (for
example ``-GNumPorts=2``).
