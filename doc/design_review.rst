=============
Design Review
=============

.. sectnum::

Findings
========

The architecture was reviewed against the requirements before design work started, by
working concrete cases through it. A second review added the cases RC-1 to RC-4, and a
review of the revised arbitration, snoop data, eviction storage and merge release added
DR-18 to DR-22. Rows DR-24 to DR-39 are faults that later tests, a seed sweep and a
read of the RTL against the specification found in the design. Each row below gives the
failing case, its severity, the fix or the reason for none, and the test or model run
that covers it. For rows up to DR-23 the testbench records each case in a cover point of
the covergroup ``cg_review``, named after the row, and the last column names a test of
``make coverage`` that reaches it. Rows DR-24 to DR-39 have no cover point of their own,
and the tests in their last column reach their cases. Rows DR-40 to DR-47 are hazards of
the registered unit boundaries planned in the architecture (section "Unit boundaries"),
found by working cases through the plan before it was built. Their tests passed on the
design before the change and pass on the present design.

.. list-table::
   :header-rows: 1
   :widths: 7 38 8 30 17

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-01
     - Two atomics from two ports to one M line issue a cycle apart, and the younger
       reads the RAM before the older writes it, so one update is lost. A snoop behind a
       write hit forwards old data, and the write then lands in an invalid way.
     - high
     - Same-line interlock in ``dh_arb`` for every op, snoops included.
     - unit test ``pipe`` (DR-01 case), top-level ``dr01_interlock``; pipe model P2;
       cover point ``dr01``, reached in ``dr01_interlock``
   * - DR-02
     - A partial write merged into an RdShared tracker needs an upgrade after GO-S and
       parks on the tracker that waits for it, so the line and its snoops hang.
     - high
     - Writes and atomics merge only into RdOwn and RdOwnNoData trackers and park on
       every other tracker until its release; reads merge into RdShared, RdAny, RdOwn
       and RdOwnNoData.
     - unit test ``pipe`` (merge mix), top-level ``merge_park_rdshared``,
       ``merge_writes``, ``false_sharing``; message model; cover point ``dr02``, reached
       in ``merge_park_rdshared``
   * - DR-03
     - A miss moves dirty victim Y to an eviction entry while a SnpInv to Y is at T1;
       the snoop misses both the entry and the tag and answers I, losing the data. Two
       reads of one line a cycle apart allocate two trackers.
     - high
     - T2 decisions bypass the allocations, eviction moves and releases ahead of them.
     - unit test ``pipe`` (DR-03 case), top-level ``dr03_victim_snoop``; pipe model;
       cover point ``dr03``, reached in ``dr03_victim_snoop``
   * - DR-04
     - An 8-line burst whose first line misses fills all return slots with later hits;
       the fill finds no slot and the port deadlocks, and with RREADY low a snoop waits
       on the engine.
     - high
     - Read primaries do not hold the tracker: the line is installed and the read
       replays as a hit. One return slot per port is kept for the next line in R order.
     - unit test ``port`` (DR-04 burst, woken by replay and by completion), top-level
       ``dr04_burst_slots``; cover point ``dr04``, reached in ``dr04_burst_slots``
   * - DR-05
     - With the tag array in single-port RAM, a T2 tag write and an I lookup meet and one
       is lost.
     - high
     - Tags in 1R1W register files with a write mask.
     - unit test ``pipe`` (DR-05 case), top-level ``dr05_tag_lookup``; cover point
       ``dr05``, reached in ``dr05_tag_lookup``
   * - DR-06
     - An AtomicLoad's fill cannot return the old value while RREADY is low, and a
       SnpInv parks on the tracker for as long.
     - high
     - Atomics keep their return slot from issue; the address is released once the line
       is installed and the atomic done.
     - top-level ``a2_snoop_latency``, ``atomics_each``; cover point ``dr06``, reached
       in ``random_merge``
   * - DR-07
     - Merged replays need a partition credit that only their own trackers hold.
     - high
     - Replays take no credit; a request sent back to its port is new.
     - top-level ``quota_snoops``; cover point ``dr07``, reached in ``quota_snoops``
   * - DR-08
     - A partition flush that holds its ports blocks the replays its trackers wait for;
       releasing only new requests lets a parked read install a line before
       CacheFlushed.
     - high
     - Ports are never held; the flushed partition is in no-allocate mode until the end.
     - top-level ``flush_partition``, ``flush_all``; cover point ``dr08``, reached in
       ``random_partitions``
   * - DR-09
     - A partial write into a word with a two-bit error re-encodes the corrupted word,
       so later reads return bad data with OKAY.
     - high
     - An uncorrectable error aborts a read-modify-write or atomic with SLVERR and keeps
       the stored code word.
     - unit test ``data`` (uncorrectable errors in partial writes and atomics),
       top-level ``ecc_double_write``, ``ecc_double_atomic``, ``ecc_double_read``; cover
       point ``dr09``, reached in ``ecc_double_write``
   * - DR-10
     - The tracker loop with 128-wide picks and a D4 fill is 163 cycles, so streaming
       reads reach only 0.785 lines per cycle.
     - high
     - Per-bank request and fill queues, fill written and released at F2, 154-cycle
       budget.
     - unit test ``mshr`` (tracker loop), top-level ``tracker_loop``, ``a1_stream``;
       cover point ``dr10``, reached in ``a1_stream``
   * - DR-11
     - Seven merged partial writes spaced by the interlock finish 44 cycles after the
       primary, past the 40-cycle snoop bound.
     - high
     - Only the primary is performed while a snoop waits on its tracker, and the merged
       requests go back to their ports as new requests.
     - top-level ``a2_snoop_latency``, ``merge_snoop``; cover point ``dr11``, reached in
       ``random_merge``
   * - DR-12
     - Partition A's fills, victim reads, RMW writes and tag writes take B's bank slots
       and RAM cycles, raising B's p99 hit latency past 10%.
     - high
     - Fill lane beside the lookup lane, two way groups with separate RAM ports, 1R1W
       tags; A3 runs A and B in different way groups.
     - top-level ``a3_isolation``; cover point ``dr12``, reached in ``a3_isolation``
   * - DR-13
     - Four ports with 32 outstanding each use exactly 128 trackers, so weights decide
       nothing in A4's miss run.
     - high
     - The miss run caps the partition at 48 trackers; the hit run contends one bank's
       RAM port with partial-write hits.
     - top-level ``a4_fairness``; cover point ``dr13``, reached in ``credit_order``
   * - DR-14
     - D3 holds alignment, the 64-bit ALU and the SECDED encoder in series, about 2.6 ns
       against 1.739 ns.
     - high
     - Alignment in D2, ALU in D3, merge and encode in D4, RAM write in D5.
     - ``make unit-timing UNIT=dh_data`` meets the period; the whole design is not timed
       in one run; cover point ``dr14``, reached in ``random_merge``
   * - DR-15
     - A host that grants E to reads makes every victim a CleanEvict, and streaming reads
       fall to 0.11 lines per cycle.
     - medium
     - RdShared accepts only GO-S (other states are protocol errors completed as GO-I);
       A1 uses RdShared; the write-back limit is stated.
     - top-level ``a1_stream``; message model; cover point ``dr15``, reached in
       ``proto_go_state``
   * - DR-16
     - 16 eviction entries and 32 pull slots held for a host round trip cap write-backs at
       0.11 and non-allocating writes at 0.22 lines per cycle.
     - medium
     - None: 16 entries is the required figure. The limits are stated in the
       specification.
     - top-level ``writeback_rate``, ``pull_rate``; cover point ``dr16``, reached in
       ``writeback_rate``
   * - DR-17
     - Scheduling tag writes on a single-port tag RAM costs about 0.2 bubbles per bank
       per cycle.
     - medium
     - Covered by DR-05.
     - unit test ``pipe`` (DR-05 case), top-level ``dr17_tag_write_rate``; cover point
       ``dr17``, reached in ``dr17_tag_write_rate``
   * - DR-18
     - A full-line write misses with RdOwnNoData and a read of another port merges. GO-E
       installs the line without data, and if the merged read wins its turn before the
       write it returns stale bytes with OKAY.
     - high
     - Merged requests are woken only after the primary has passed T2, and the pending
       bit keeps the line from hits until then.
     - unit test ``pipe`` (merged requests replay after the primary); top-level
       ``merge_nodata_read``, ``merge_snoop``; cover point ``dr18``, reached in
       ``merge_nodata_read``
   * - DR-19
     - The deficit reload waits for ports blocked on a credit. Credit-starved ports of A
       keep their deficit, reloads stop, B runs out and loses every same-bank collision
       with A, and B's p99 latency rises past 10%. Read as a strict deficit round-robin,
       the same rule leaves a tracker's write waiting behind another port's credit.
     - high
     - Work-conserving pick (ports with deficit first, any ready port otherwise). The
       reload ignores ports waiting for a credit or a return slot. Credit takes are
       ordered by a second deficit counter per port.
     - top-level ``a3_isolation``, ``a4_fairness``, ``credit_order``,
       ``deficit_reload``, ``tracker_write_wait``; unit test ``pipe`` (credit order);
       cover point ``dr19``, reached in ``tracker_reserve``
   * - DR-20
     - Trackers are full, GO-E arrives for 16 lines with data delayed, and 16 SnpInv fill
       the snoop queue. If each snoop took a snoop data entry at issue and kept it while
       parked, none could re-issue after its release, and no D2H Rsp or H2D Req credit
       would follow.
     - high
     - Each snoop queue entry owns the snoop data entry of the same index. The entry and
       its H2D Req credit are freed when the response has been sent and any forwarded
       data has left on D2H Data. A parked snoop keeps its entry.
     - unit test ``snp`` (held snoop data case), top-level ``snoop_data_full``,
       ``snoop_data_parked`` and ``credit_full``; cover point ``dr20``, reached in
       ``snoop_data_full``
   * - DR-21
     - Partition A holds 13 of 16 eviction entries and B reserves 2. Four misses of A
       with dirty victims reach T1 in four banks, all read one registered count, and
       three allocate, taking B's reserved entries.
     - medium
     - The offers of one cycle are counted against the registered occupancy in bank
       order, so a bank is offered a partition only while the banks ranked ahead of it
       leave headroom.
     - unit test ``evict`` (same-cycle misses case); cover point ``dr21``, reached in
       ``random_partitions``
   * - DR-22
     - Flush operations rank above all port operations, so a partition flush walking
       sets with nothing to evict holds a bank's lookup lane for about 64 cycles and
       stalls another partition's hits.
     - medium
     - Flush operations rank below ready ports with deficit and above ready ports
       without.
     - top-level ``flush_beside_hits``; unit test ``pipe`` (flush rank); cover point
       ``dr22``, reached in ``flush_beside_hits``
   * - RC-1
     - With a one-way partition mask, a miss in a set picks as victim the M line that has
       an older partial write in flight, and the victim is read before the write lands.
     - high
     - At T2 a way with a read-modify-write or atomic not yet written is never chosen as
       victim or flushed; the op parks on the set.
     - unit test ``pipe`` (RMW victim case), top-level ``victim_rmw_busy``; pipe model
       P1; cover point ``rc1``, reached in ``victim_rmw_busy``
   * - RC-2
     - Undelivered non-cacheable reads can hold every tracker and block the read that
       would free a return slot.
     - high
     - Non-cacheable data that finds no return slot is discarded, its tracker freed, and
       the request goes back to its port as new.
     - unit test ``mshr`` (discard and retry of undelivered non-cacheable data); message
       model; cover point ``rc2``, reached in ``random_partitions``
   * - RC-3
     - A tracker could release its address before its merged reads are served.
     - medium
     - The address and pending bit stay with the tracker until the primary and every
       merged request have passed T2 or gone back to the port. The tracker then settles
       through the fill lane, whose F2 clears the pending bit and releases the address.
       A read without a return slot goes back at its wake.
     - unit tests ``pipe`` (pending bit kept until the settle, merged reads sent back),
       ``port`` (merge wakes, reads sent back without a slot, owned requests sent back
       at the release), ``mshr`` (settle clears the pending bit, release checks);
       top-level ``merge_reads``, ``merge_go_i``, ``merge_go_err``, ``random_mixed``;
       cover point ``rc3``, reached in ``merge_reads``
   * - RC-4
     - The RAM port is scheduled at pick, but the way group of a hit or victim is known
       only at T2.
     - high
     - Engine ops reserve their partition mask's groups; a hit or victim in an
       unreserved group leaves T2 without side effects and is retried with both groups;
       snoops and flushes reserve both.
     - unit test ``pipe`` (way-group case), top-level ``way_group_retry``; pipe model
       P3, P4; cover point ``rc4``, reached in ``way_group_retry``
   * - DR-23
     - A port writes line A while an older write of the same ID waits, so the write is
       performed at once and its B comes late. The DirtyEvict of A is answered GO-Err,
       the port writes the whole line again without allocating (ItoMWr), and another
       port fetches A with RdOwn before the first B. The reference model counts the
       first write as performed on the fetched line and rejects the ItoMWr bytes that
       the line holds.
     - medium
     - None in the design, which performs the two writes of A in the order the port
       formed them and loses the first with the dropped line. The reference model no
       longer takes the later fetch as the performance time of a write whose data was
       complete before the DirtyEvict was sent. It ends the bytes of a port's earlier
       write at the B of the port's later write to the line, counts a write seen before
       the GO-Err as lost with the line, and holds an atomic whose R came before the
       GO-Err to the value it was issued against.
     - top-level ``port_order`` (default and reduced builds), ``random_partitions``,
       ``model_full_line_after_partial``, ``model_dropped_write``,
       ``model_atomic_dropped_line``
   * - DR-24
     - Five ports of a partition with four credits all get a permit, and one of them
       takes a second read into its spare before the kept permits are dropped. Its head
       then waits for a credit with a credit request behind it, the port's replay is
       refused, and the trackers holding every credit wait for that replay.
     - high
     - An aside entry in the request stage takes a replay or tracker write behind two
       credit requests and swaps it to the head, so a replay is refused only behind
       another operation that needs no credit.
     - unit test ``arb_permit``; top-level ``p7_replay_swap``, ``credit_order``,
       ``credit_single``, ``credit_full``, ``tracker_loop``; proof ``dh_arb_req``
   * - DR-25
     - Partial writes of both way groups of one bank, picked one per cycle, keep one
       group's data port reserved at P+3 in every cycle, so a snoop to the bank waits
       for as long as they continue (2,129 cycles in the test).
     - high
     - A snoop clear of the interlock and not picked sets a registered hold flag, which
       keeps partial writes and atomics of the bank from the pick until the snoop is
       picked, at most 6 cycles after it reaches the bank; asserted by
       ``dh_arb_bank_chk``.
     - top-level ``starve_snoop_partial`` and ``starve_snoop_written`` seeds 1 and 2,
       ``a2_snoop_latency``, ``quota_snoops``, ``snoop_burst_random``
   * - DR-26
     - The same partial writes keep a flush operation of the bank from the pick, and a
       flush by address makes no progress while they continue.
     - high
     - A flush operation clear of the interlock and not picked sets a second hold flag
       with the same effect. It is picked within 6 cycles in which the bank picks no
       snoop and no port with deficit and grants no fill; the bound is stated in the
       specification and asserted by ``dh_arb_bank_chk``.
     - top-level ``starve_flush_partial`` seeds 1 and 2, ``flush_addr``,
       ``flush_all``, ``flush_partition``, ``a3_isolation``
   * - DR-27
     - A flush by address evicts its line, and a write that waited on the line's eviction
       entry fetches it again with RdOwn (a read with RdShared) before the CLFlush. The
       CLFlush leaves while the block holds the line, and the host's snoop filter drops
       the device at its GO, so the held copy goes stale.
     - high
     - The flush sequencer holds the line from the command until the flush ends. A new
       engine access to it gets OutParkFlush at T2 and waits for the done pulse, while
       replays of a live tracker pass. The CLFlush op is refused while its line is
       valid or pending in the bank. ``dh_tag_chk`` asserts that no CLFlush tracker is
       allocated for a valid line or a line in the eviction buffer, and that no held
       access is given a fetch.
     - top-level ``flush_addr_refetch``, ``flush_addr`` (default and reduced builds),
       ``review_flush_addr_part``; unit tests ``csr`` (hold during the flush ops, none
       at the done pulse) and ``pipe`` (accesses held on a line in the random mix)
   * - DR-28
     - An atomic of a partition whose way mask is 0 misses its line. No victim can be
       found, so it parks on the set, wakes and parks again without end, and every
       later response of its ID waits behind it.
     - medium
     - The atomic gets OutError and is answered SLVERR without a host request.
       ``dh_tag_chk`` asserts that a set park always has a pending or RMW-busy way to
       wait for, and that an atomic of such a partition never allocates.
     - top-level ``atomic_no_ways`` seeds 1 and 2 (SLVERR, no D2H request, a hit of
       the same ID answered after it)
   * - DR-29
     - A flush by address evicts its line while a write of another port waits on the
       line's eviction entry. The write then fetches the line again with RdOwn, and the
       CLFlush leaves while the line is held M, so the host sees CLFlush for a line the
       device owns. A read fetching the line again leaves it S in the same way.
     - high
     - No engine access may fetch the line from the flush's decision to its CLFlush GO,
       and no CLFlush may leave while the line is valid in any state or in the eviction
       buffer. The reference model flags a read request for the line (RdCurr, RdShared,
       RdAny, RdOwn, RdOwnNoData) between the flush command and the CLFlush GO, unless
       an access to the line was already in flight at the command, and a CLFlush of a
       line held E or M, held S after such a fetch, or in the eviction buffer. Open in
       this release (see the known issues of the README).
     - top-level ``flush_addr_refetch`` (fails at the RdOwn), ``flush_addr``,
       ``random_partitions``
   * - DR-30
     - Every tracker credit of a partition is held by trackers that wait for replays of
       one port, its reads and writes merged into other ports' misses or its own miss,
       while that port has new misses waiting for a credit. A replay refused behind
       those misses leaves every tracker waiting, and no credit returns.
     - high
     - Replays take no credit and pass the port's new requests in every state of the
       credit grant. The test builds the case for pool-only, reserve-only and mixed
       credits and for a pool cut short by another partition's reserve, with the last
       credit taken by the port, raced for by several ports, or held by the host, and
       with the other credits held by the host around the port's own miss. Each replay
       must complete before the credits held by the host are answered. It
       passes on the present design, so the dropped permit of the unit test is not
       reached from the pins.
     - top-level ``credit_replay_deadlock`` seeds 1 to 3; unit test ``arb_permit``
   * - DR-31
     - W beats arrive ahead of their AW while the port holds 32, 31 or 30 line
       requests. A beat ahead of its AW must not drop ``arready``, and once the AW is
       taken the ready rows of the port apply as for any write.
     - medium
     - The ready rows are replayed at the pins in every cycle with the W beats of each
       write taken in AW order, whether they came before or after the AW. A refused beat
       counts for the refused W row only once its AW has been accepted. The full row
       fails while written lines are held, as in ``ready_full`` (see the known issues of
       the README).
     - top-level ``ready_w_before_aw`` seeds 1 and 2
   * - DR-32
     - A SnpInv parks on an RdShared tracker with a merged read a few cycles after its
       GO and data have completed it. The urgent entry brings the tracker to F2 within
       5 cycles, but F2 keeps it for the primary's replay, which takes 23 cycles, and
       the settle waits 9 more in the completion queue, so the snoop is answered after
       52 cycles. The parked-fill assertion bounds only the F2 and did not fire.
     - high
     - A read primary with a snoop parked by F1 is freed at F2 and its merged requests
       go back at the release broadcast. ``dh_mshr_chk`` also bounds the F2 of a parked
       tracker from the unit's inputs and asserts that a parked read is freed there.
     - top-level ``a2_snoop_latency`` (seed 4, seeds 1 to 200 run); unit test ``mshr``
       (read freed at F2 with merged requests). Five seeds of the sweep still answer
       a snoop after 41 to 51 cycles behind a write replay or a replay after F2, and
       are in the known issues of the README.
   * - DR-33
     - A tracker filled through the urgent entry leaves its skipped entry in its bank
       fill queue. Its index is freed and allocated again, and the skip bit of the
       earlier use keeps the new use out of the urgent entry, so a snoop parked on it
       waits behind the whole queue, past the 24-cycle F2 bound.
     - high
     - Each tracker records the bank and slot of its queue entry. An entry that its
       tracker's record no longer names is dropped at its grant, and a new entry clears
       the skip bit, so the new use takes the urgent entry at once.
     - unit tests ``mshr_parked_reuse``, ``mshr`` (urgent fills and skipped entries)
   * - DR-34
     - The partition of a credit returned by a replay free is loaded only with its valid
       and credit bits. A fault that widens that enable survives every test, because
       ``dh_arb_credit`` reads the partition only with the valid bit.
     - low
     - The enable is removed and the partition is loaded in every cycle.
     - unit test ``mshr`` (partition of every returned credit)
   * - DR-35
     - The host answers an ItoMWr with GO_WritePull and sends a copy of the pull while
       the tracker still waits for its pull data to leave. The tracker keeps no record of
       the first pull, so the copy goes to the pull slot and no host protocol error is
       counted.
     - medium
     - The tracker table keeps a ``pulled`` bit, set by the pull that ``dh_h2drx``
       delivers and cleared at allocation, and exports it in the tracker status.
       ``dh_h2drx`` merges in the pull it sent in the previous cycle and drops a second
       pull as ``ProtoPullIdle``.
     - top-level ``review_second_pull_trk`` (copy in the next cycle),
       ``review_second_pull_trk_late`` (copy four cycles later, pull data held by
       withheld D2H Data credits); unit test ``h2drx`` (WritePull or GO_WritePull one to
       four cycles after the first pull)
   * - DR-36
     - A WritePull reaches ``dh_h2drx`` one or two cycles after the GO-I of a CleanEvict,
       before the entry status shows the entry released. The pull is delivered to the
       entry and not counted as a host protocol error.
     - medium
     - The entry status carries the entry's ``dirty`` bit. A pull for a clean entry whose
       GO is recorded, or was sent in the previous cycle, is dropped as
       ``ProtoPullIdle``.
     - unit test ``h2drx`` (WritePull one to four cycles after the GO-I)
   * - DR-37
     - With R or B held by the engine, a port takes an AR while it holds 32 or more line
       requests. A line's entry is freed once its last R beat or its B is loaded into the
       response register, before the engine takes it, and the entries of a write burst's
       later lines are freed before the burst's B. A WRAP read that comes back to its
       first line lets the next AR in as soon as the first line's last beat is loaded.
     - high
     - An entry is freed, and a WRAP read's first line gives up its slot, only after the
       handshake of its last R beat and of its B. The first entry of a write burst holds
       the burst's line count, which leaves the count in the cycle after the B handshake.
     - top-level ``ready_full``, ``ready_wready``, ``ready_wrap_read``; unit test
       ``port`` (held count against the table in the bound checker)
   * - DR-38
     - No test sends W beats ahead of their AW at a full port or at a port one or two
       line requests short of full, so the ready rows are not checked for that case.
     - medium
     - None in the design. A unit test drives the case and checks every ready row at the
       pins in every cycle, with the rows computed from the pins.
     - unit test ``port_review`` (``w_ahead_full``, ``w_ahead_short_one``,
       ``w_ahead_short_two``)
   * - DR-39
     - A request parked on its set without a tracker release leaves on a free-running
       8-cycle tick, after 9 to 16 cycles depending on the tick's phase at reset, so no
       test can state the cycle in which it is presented again.
     - low
     - A 3-bit counter in each entry, loaded with the OutParkSet outcome, presents the
       request again exactly 8 cycles after its outcome when nothing else of the port is
       presented first.
     - unit test ``port`` (set park without a release)
   * - DR-40
     - A completion is delivered at F2 against a return-slot credit that its port granted
       ahead of time, before the port knows which entry completes. The reserve slot is
       kept for the oldest line owed on R, so it cannot be granted as such a credit. When
       three younger lines of one ID hold the other slots and the oldest line of that ID
       is a non-cacheable read (RdCurr, or a read answered GO-I or GO-Err), no credit is
       ever free for its completion. The completion is dropped and the read sent back as
       new on every try, so the ID never progresses on R.
     - high
     - The port grants a reserve credit that names the entry owed next on R, and the
       completion of that entry takes the reserve slot through it. General credits are
       lent only from the other free slots.
     - top-level ``completion_reserve_slot`` (an RdCurr, or an RdShared answered GO-I,
       ahead of five hits of its ID, served with one host request)
   * - DR-41
     - A completion that needs a slot reaches the head of the completion queue while its
       port has no credit, because the engine holds RREADY low with every slot full. No
       fill is requested once the completion queue has waited three cycles, so the fill
       lane of all four banks stops behind the engine's R channel. Snoops parked on
       filled trackers of other ports then pass the 24-cycle F2 bound and the 40-cycle
       answer.
     - high
     - A completion without a usable credit is decided at its F2 from the registered credit
       count: its data is dropped and the read sent back as new, so no completion waits
       in the completion queue for a port.
     - top-level ``completion_rready_held`` (an RdCurr of a port with RREADY held low
       and every slot full, beside snoops on the fills of another port)
   * - DR-42
     - Offers are applied a cycle late. A bank whose op allocated at T2 and has no op at
       T1 or T2 in the next cycle still holds the taken index in its offer, and the
       hand-back can return it to the free list, so a second op is given the same
       tracker. For eviction entries and pull slots, the headroom of a partition is
       counted from the registered allocations, which miss the T2 allocation of the cycle
       in which the next offer is registered at T1. Two banks can then take the last
       entry of the headroom in adjacent cycles and hold part of another partition's
       reserve.
     - high
     - A bank hands an index back only with no op at T1, T2 or T3, and the free list removes
       an index named by a T3 record. The eviction and pull offers rank the banks whose
       take is not yet counted ahead of the banks of the cycle.
     - top-level ``evict_reserve_burst`` (dirty victims of one partition in four banks
       with the host holding every GO, then entries freed one at a time, the partition
       never above the unreserved entries); ``merge_reads`` seed 108, ``merge_writes`` seed 103 and
       ``merge_go_err`` seed 106 for the hand-back, where the reference model flags a
       CQID still in use
   * - DR-43
     - A snoop at T2 forwards the dirty line of an eviction entry before its GO, while the
       GO_WritePull that reached the H2D Rsp input a cycle earlier lands in the entry at
       the end of that T2. The snoop's record reaches the entry at T3, a cycle after the
       pull can be granted on D2H Data, so the pull leaves without the stale flag behind
       the forwarded data and can overwrite a newer host write (M5, M6).
     - high
     - An eviction entry named by a T3 snoop record is not released in that cycle, and write
       data granted in that cycle is marked stale from the record.
     - top-level ``snoop_evict_pull_adjacent`` (GO_WritePull from 2 cycles ahead of the
       snoop to 8 cycles after it, with the stale flag checked by the reference model,
       which now takes a snoop answered M or E after its entry's GO arrived as answered
       from the entry)
   * - DR-44
     - The request queue takes the allocation from the T3 record at P+4, so a request
       written into the head register leaves at P+5. The tracker loop then needs 155
       cycles against 154. Presenting the T3 record from the head instead runs a flop of
       ``dh_tag`` through ``dh_mshr`` into the rotation of ``dh_d2hreq``, which is not one
       of the remaining exceptions.
     - high
     - An empty request queue presents the T3 record as its head, so a request leaves one
       cycle after its allocation and the loop stays at 154 cycles. The path is listed
       among the remaining exceptions with a 15% share.
     - top-level ``tracker_loop`` (154 cycles), ``hit_latency`` (10 cycles), ``a1_stream``
   * - DR-45
     - The T1 search shows a tracker live that is released in the cycle of the snoop's
       T2, by an F2 or by a merge wake that settles its tracker in the cycle it leaves.
       The rule that a release of cycle c is seen by every T2 decision of cycle c holds
       only for releases decided a cycle ahead. A snoop that parks on the released
       tracker sets the parked bit on a free index or on its next use, and waits for
       that use's release, a host round trip past the 40-cycle bound.
     - high
     - Releases, completions, settles and merge wakes decided in the T1 cycle are registered
       as records and gate the search result at T2 through compares with the registered
       tracker index.
     - top-level ``go_snoop_adjacent`` (data before the GO, or the snoop 0 to 3 cycles
       after data that follows the GO, so the F2 falls next to the snoop's T2),
       ``a2_snoop_latency``
   * - DR-46
     - The op one ahead is applied at T2 by ``dh_tag`` from its own T3 records, and the
       plan names only the recent-allocation and snoop park registers. The op one ahead
       can also move a victim to an eviction entry (the DR-03 case), release its tracker
       at a replay, take an eviction entry or pull slot, and decide a merge wake. Each of
       these must reach the next T2 in the same way.
     - medium
     - Every T3 record that changes a table is applied by ``dh_tag`` to the next T2 of its
       bank (the architecture's section "Decision records"). Replay releases and merge
       wakes reach it through the release records of ``dh_mshr``.
     - top-level ``dr03_victim_snoop``, ``merge_writes``, ``snoop_after_go_e``
   * - DR-47
     - The GO-before-snoop rule rests on a snoop reaching T1 at least four cycles after
       the H2D Req input, which is not given in any stage table. A snoop path made
       shorter (a queue bypass into P) would narrow the three cycles of margin without
       notice. The GO of an eviction entry is not named among the changes patched into
       the T1 search, although a snoop in the cycle of that GO must be answered I, I, no.
     - low
     - The architecture lists the snoop's stages from the H2D Req input to T2, and the GO of
       an eviction entry is patched into the T1 eviction search.
     - top-level ``go_snoop_adjacent`` (tracker GO), ``snoop_evict_pull_adjacent``
       (eviction GO)

Model counterexamples
=====================

The protocol models found the cases below. They are specified in the interface
specification (section "Protocol model") and the architecture (section "Pipeline
model"), and each has a directed test.

.. list-table::
   :header-rows: 1
   :widths: 8 52 20 20

   * - ID
     - Case
     - Fix
     - Test
   * - M1, P6
     - The fill of a write primary clears the pending bit, and a miss in the same set
       takes the line as victim before the write is re-presented.
     - pending bit kept until the replay
     - ``write_fill_victim``
   * - M3, P5
     - A snoop after GO-E for a write is answered before the write.
     - snoop parks on a tracker with a cacheable GO
     - ``snoop_after_go_e``
   * - M4
     - A snoop overtakes the GO-S of a read and a stale copy stays after the host
       writes.
     - GO before snoop, same-cycle GO first
     - ``go_snoop_same_cycle``
   * - M5, M6
     - A snoop to a victim waiting for its GO is answered I, or its stale pull data
       overwrites newer memory.
     - eviction-entry lookup and stale flag
     - ``snoop_evict_before_pull``
   * - M7
     - A tracker freed at GO-Err before its data leaves the data naming an idle or reused
       tracker.
     - read trackers freed after GO and data
     - ``go_err_rdown_write``
   * - M8
     - The fill of an upgrade keeps the S copy that a SnpInv invalidated meanwhile.
     - upgrade fills install H2D data
     - ``upgrade_snoop_race``
   * - P2
     - Two partial writes to one line a cycle apart lose a byte.
     - same-line interlock
     - top-level ``dr01_interlock``
   * - P1, P3, P4
     - Victim with a write in flight, and two accesses on one way group's RAM port.
     - RMW-busy ways, group reservation and retry
     - top-level ``victim_rmw_busy``, ``way_group_retry``
   * - P7
     - With one credit, a partial write holds it while the port's next request waits at
       the head of the request stage, and the write's replay stays behind it in the
       spare.
     - replay swapped to the head
     - top-level ``p7_replay_swap``
   * - P10
     - The fill grant of a read with a merged request returns the credit that its settle
       returns again.
     - early credit only without merged requests
     - top-level ``p10_merge_credit``

Findings of later tests
=======================

The cases below were found by tests and probes after the design was built. A case
without a fix is in the known issues of the README with its figure.

.. list-table::
   :header-rows: 1
   :widths: 8 52 20 20

   * - ID
     - Case
     - Fix
     - Test
   * - T1
     - The link returns its initial D2H credits in the cycles after ``rst_n`` rises,
       while the reset synchronizer still holds the block, so they are lost, and a link
       with one credit per D2H channel never sends a D2H Req.
     - D2H credits count only from the block's first H2D credit return, which the link
       sees; an earlier one is a link protocol error
     - ``credit_single``, ``credit_full`` (default and reduced builds)
   * - T2
     - An H2D Rsp error and an H2D Data error arrive in one cycle while another error
       waits to be reported, and one of them is not counted.
     - backlog count of errors in ``dh_h2drx``
     - unit test ``mshr`` (error bursts), ``proto_more``
   * - T3
     - A snoop parks on a tracker whose GO and data have both arrived, and the tracker
       waits behind older fills, completions and read-modify-write reservations of its
       bank's fill lane, so the snoop is answered 62 cycles after its arrival.
     - urgent entry of the fill lane, chosen from the parked bits, which requests the
       lane ahead of the bank queues; F2 within 24 cycles, asserted by ``dh_mshr_chk``.
       A tracker index reused before its skipped fill entry is popped is DR-33.
     - ``a2_snoop_latency`` seeds 1 and 7, ``snoop_parked_fill_queue``
   * - T4
     - The last free indices sit in the offers of banks without requests while two
       banks retry their misses. A bank given a handed-back index has no operation at T1
       or T2 between its retries and hands it back again, so the banks trade the indices
       with no allocation until the first GO frees a tracker.
     - a starved bank keeps its offers until its next credited operation reaches T1,
       or for 32 cycles without one; hand-back runs with no allocation and the
       32-cycle lapse asserted by ``dh_mshr_freelist_chk``
     - ``free_starved_keep`` seeds 1 and 2, ``merge_reads`` seed 108, ``merge_writes``
       seed 103, ``merge_snoop``, ``merge_go_i`` and ``merge_go_err`` seed 106 (reduced
       and wide builds as well)

Cover points
============

The cover points are sampled by the testbench at the pins, with line and tracker state
taken from the reference model, so each records the visible event that leads into its
case rather than the internal race itself. The points of the review rows are in the
covergroup ``cg_review``, and those of the five corner cases of the requirements are in
``cg_corner``. The table below gives the event that samples each point.

============================= ===============================================================
Cover point                   Event sampled
============================= ===============================================================
``dr01``                      A write or atomic opens on an E or M line while another port's
                              write or atomic to the line is open
``dr02``                      A partial write opens while an RdShared or RdAny of the line is
                              live
``dr03``                      An eviction request leaves while a snoop of the line is
                              unanswered
``dr04``                      A read burst over at least 8 lines opens with its first line
                              invalid
``dr05``                      A cacheable GO and an engine access to the same bank fall within
                              one cycle
``dr06``                      A snoop arrives while an atomic to the line is open
``dr07``                      An access joins a live tracker while its partition is at its
                              tracker limit
``dr08``                      A partition or full flush starts while engine accesses are open
``dr09``                      A partial write completes on a line with a two-bit error
``dr10``                      A read request leaves with at least three quarters of the
                              trackers live
``dr11``                      A snoop arrives on a live tracker with two or more member ports
                              and a write open
``dr12``                      Fill data arrives while a port of another partition has an
                              access open
``dr13``                      An access opens while its partition, capped below
                              ``NumTrackers``, is at its limit with four of its ports busy
``dr14``                      An atomic opens on an E or M line
``dr15``                      An RdShared is answered GO-E or GO-M at the pins
``dr16``                      An eviction request leaves with all 16 entries live
``dr17``                      Two cacheable GOs to one bank fall within one cycle
``dr18``                      A read joins a live RdOwnNoData of another port
``dr19``                      An access opens while another partition is at its tracker limit
``dr20``                      A snoop arrives with at least 15 snoops unfinished
``dr21``                      An eviction request leaves with at least 13 entries live and an
                              eviction reserve set
``dr22``                      An access opens while a partition or full flush runs
``rc1``                       A DirtyEvict leaves while a write or atomic to the line is open
``rc2``                       A second RdCurr leaves while the one read that caused the first
                              is still open
``rc3``                       A read joins a live tracker that already serves another port
``rc4``                       An access of a one-group partition opens on a valid line filled
                              for a partition of the other group
``snoop_after_go_e``          A snoop arrives within 4 cycles of a GO-E or GO-M for an RdOwn
                              or RdOwnNoData of the line
``snoop_evict_before_pull``   A snoop arrives on a DirtyEvict entry not yet pulled
``go_err_rdown_write``        An RdOwn is answered GO-Err while a write to the line is open
``false_sharing``             The device sends RdOwn for a line for the second time after a
                              host CPU write took it
``quota_snoops``              A snoop arrives while a partition is at its tracker limit
============================= ===============================================================
