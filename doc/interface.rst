=====================================
Dehradun-DCOH Interface Specification
=====================================

.. sectnum::

.. contents::
   :local:
   :depth: 1

Overview
========

Dehradun-DCOH is the CXL.cache coherency agent of a Type 1 accelerator. It keeps a
MESI cache of host memory, 8-way and four-bank, that is shared by up to eight AXI5
engine ports, and it exchanges coherence messages with the host home agent on the six
CXL.cache channels. Engine reads, writes and atomics are served from the cache when the
line is held in a suitable state and otherwise become requests to the host. The host
snoops the cache on its own channel. Partitions give each group of ports its own ways,
tracker quota and write-back slots. Registers, counters and flush commands sit on APB4.

The messages at the host channels are the block's own enumerations from the package
``dh_pkg``. Their encoding into flits, the ARB/MUX and any clock crossing belong to the
link layer outside the block. The protocol subset follows "CXL 4.0 Internals, Ch 7:
CXL.cache", in its sections on the D2H and H2D messages, on cache state and GO
responses, and on the snoop flow.

Terms used below are these. A *line* is 64 bytes at a 64-byte aligned address. The
*line address* is ``paddr[51:6]``. A *tracker* holds one request to the host. An
*eviction entry* holds one victim line until the host has pulled it. *Allocating*
means that the access may install the line in the cache.

Parameters
==========

The block is built with the parameters below. The default build is the first column.

================== ========== ============= ==========================================
Parameter          Default    Range         Effect
================== ========== ============= ==========================================
``NumPorts``       8          2 to 8        AXI5 engine ports
``NumTrackers``    128        32 to 128     outstanding requests to the host
``CapacityKib``    128        32 to 256     cache size; sets per bank = CapacityKib/2
``NumPartitions``  8          1 to 8        partitions with their own registers
================== ========== ============= ==========================================

The fixed sizes that verification needs are listed in the next table.

================================== =========
Quantity                           Value
================================== =========
Ways                               8 (two way groups, ways 0 to 3 and 4 to 7)
Banks                              4, selected by ``paddr[7:6]``
Eviction (write-back) entries      16
Write-pull slots                   32
Snoop queue (H2D Req credits)      16
H2D Rsp and H2D Data buffers       4 each
D2H credit counters                up to 64 each
Line requests in flight per port   32
Read return slots per port         4
AXI ID width                       8 bits
Host ID (``uqid``) width           12 bits
================================== =========

A physical address splits into the line offset ``[5:0]``, the bank ``[7:6]``, the set
``[7+SetWidth:8]`` and the tag above it, where ``SetWidth`` is log2 of the sets per
bank (6 at 128 KiB). Sequential lines rotate across the banks.

Clock and reset
===============

The block has one clock, ``clk``, for every port, and one active-low reset, ``rst_n``.
Every port therefore lies in the single reset domain, and there is no reset of a part
of the block.

=========== ====== =====================================================================
Signal      Dir    Description
=========== ====== =====================================================================
``clk``     in     rising-edge clock, 575 MHz target
``rst_n``   in     active-low reset, asserted asynchronously, released through a
                   two-flop synchronizer and a reset stage flop per unit inside the
                   block
=========== ====== =====================================================================

While ``rst_n`` is low, and after its rise until the first cycle given below, the
outputs hold the values in the table below, so no port accepts a transfer.

========================================= =============================================
Output                                    Value in reset
========================================= =============================================
``eng_awready``, ``eng_wready``,          0
``eng_arready``
``eng_bvalid``, ``eng_rvalid``            0
``d2h_req_valid``, ``d2h_rsp_valid``,     0
``d2h_data_valid``
``h2d_req_credit_return``,                0
``h2d_rsp_credit_return``,
``h2d_data_credit_return``
``apb_pready``, ``apb_pslverr``           0
``irq``                                   0
========================================= =============================================

Reset clears every control state: valid, pending and MESI bits (every line becomes
invalid), trackers, eviction entries, pull slots, snoop queue, port tables, credit
counters, flush state, error logs, counters and registers (to the reset values of
section 6). The contents of the data and tag RAMs are not cleared and are never used
before a line is installed again.

A reset in the middle of traffic abandons every transfer in flight on every port. AXI
transactions in flight get no response, and host messages in flight are lost, so the
engines, the link layer and the host side must be reset together with the block. After
the release the block behaves exactly as after a power-on reset: it returns its H2D
credits (section 5.2) and starts every D2H credit counter at zero. The first cycles are
counted from the cycle in which ``rst_n`` rises. An APB transfer, an AR and an AW
presented in that cycle are all taken in the fourth cycle after it, and the first H2D
credit returns are raised in that fourth cycle. Nothing is taken or returned earlier.

The link cannot observe the synchronized release, so it must not return D2H credits
as soon as ``rst_n`` rises. Section 5.2 gives the first cycle in which a returned D2H
credit counts, and a credit returned before it is lost.

The reset tests are: reset alone with no traffic, reset asserted in the middle of mixed
traffic on every port and channel, an AXI read, an AXI write and an APB access each
presented in the cycle in which ``rst_n`` rises, the H2D credit returns that follow it,
and a host holding one credit, and one holding 64 credits, on every D2H channel that
returns them from the first cycle in which they count, both after power-on and after a
reset in the middle of traffic.

Engine ports
============

Signals
-------

Each of the ``NumPorts`` ports is an AXI5 subordinate with a 256-bit data bus. The
channel payloads are packed structures from ``dh_pkg``, one element per port.

=============== ====== ============== ==================================================
Signal          Dir    Type           Fields
=============== ====== ============== ==================================================
``eng_awvalid`` in     bit per port
``eng_awready`` out    bit per port
``eng_aw``      in     ``axi_aw_t``   ``id[7:0]``, ``addr[51:0]``, ``len[7:0]``,
                                      ``size[2:0]``, ``burst``, ``lock``,
                                      ``cache[3:0]``, ``prot[2:0]``, ``atop[5:0]``
``eng_wvalid``  in     bit per port
``eng_wready``  out    bit per port
``eng_w``       in     ``axi_w_t``    ``data[255:0]``, ``strb[31:0]``, ``last``
``eng_bvalid``  out    bit per port
``eng_bready``  in     bit per port
``eng_b``       out    ``axi_b_t``    ``id[7:0]``, ``resp``
``eng_arvalid`` in     bit per port
``eng_arready`` out    bit per port
``eng_ar``      in     ``axi_ar_t``   ``id``, ``addr``, ``len``, ``size``, ``burst``,
                                      ``lock``, ``cache``, ``prot``
``eng_rvalid``  out    bit per port
``eng_rready``  in     bit per port
``eng_r``       out    ``axi_r_t``    ``id``, ``data[255:0]``, ``resp``, ``last``
=============== ====== ============== ==================================================

``prot`` is accepted and ignored. ``resp`` uses ``AxiRespOkay`` (0) and
``AxiRespSlvErr`` (2) only. While ``bvalid`` or ``rvalid`` is high, every bit of the
payload is 0 or 1.

Supported transactions
----------------------

The port supports the AXI5 properties in the table below. Anything not listed is
answered as an unsupported request (section 8).

================ ===============================================================
Property         Support
================ ===============================================================
Burst            INCR with ``len`` 0 to 255, and WRAP with 2, 4, 8 or 16 beats.
                 FIXED bursts are answered with SLVERR on every beat and on B,
                 and nothing is accessed. A burst must not cross 4 KiB.
Size             1 to 32 bytes per beat (``size`` 0 to 5), unaligned start
                 addresses allowed for INCR. Narrow beats use the lanes given by
                 the address, as AXI defines.
Write strobes    Any pattern. Bytes with a low strobe are not written.
Cache            A request is allocating when ``cache[1]`` (Modifiable) is set
                 and at least one of ``cache[2]`` and ``cache[3]`` (allocate
                 hints) is set. Any other value makes it non-allocating. Every
                 access is coherent whatever ``cache`` says.
Lock             Exclusive accesses (``lock`` = 1) are not supported. An
                 exclusive read is performed as a normal read and answered OKAY.
                 An exclusive write writes nothing and is answered OKAY
                 (exclusive failure). Whether it sends the D2H request of an
                 ordinary write of its lines is not specified.
Atomics          ``atop`` as in the table of section 4.4. Executed in the cache
                 on a line held E or M.
Ordering         Responses with one ID on one channel return in request order.
                 Different IDs, and reads against writes, are not ordered,
                 and the R beats of reads with different IDs can be
                 interleaved.
Outstanding      Up to 32 line requests per port in flight. ``wready`` can be
                 low only while the port is full, apart from W beats that
                 arrive ahead of their AW. The address channels are ready as
                 given below.
================ ===============================================================

A port is full while it holds 32 or more line requests. A burst holds one line request
for each line it touches, and every line request of a write burst is answered by the
burst's B. An unsupported burst (section "Errors") and an exclusive write hold one line
request each, whatever lines they touch. A WRAP read burst that starts inside a line and
whose wrap window is larger than a line comes back to its first line after its other
lines. It holds one more line request for the wrapped beats. A WRAP read burst whose
window is one line or less never leaves its line and holds one line request.

A line request is counted from the cycle after the address handshake of its burst. It is
counted through the cycle after the handshake of its last response, which is the last R
beat of the line request or the burst's B, and one cycle longer for the first line of a
WRAP read burst that comes back to it. A port can therefore still be full in the cycle
after the response that takes it below 32 line requests. A burst accepted while the port
is not full can take the count past 32, and its later lines then wait for earlier line
requests to finish.

Once the port takes AXI addresses after reset (section 3), ``arready`` and ``awready``
are high except in the cycles given in the table below.

============================ ===================================================
Ready low                    Cycles
============================ ===================================================
``arready`` and ``awready``  while the port is full
``arready`` and ``awready``  the cycle after an AR and an AW are accepted
                             together, when either burst takes half or more of
                             the line requests left
``arready``                  while an accepted read burst is split, which takes
                             one cycle for each line request after its first,
                             and longer only while the port is full or after a
                             refused W beat
``arready``                  the cycle after a W beat is refused once its AW has
                             been accepted
``arready``                  while a WRAP read burst that comes back to its
                             first line has not yet sent the beats of that line
                             (section 4.3)
``awready``                  from the cycle after an AW is accepted through the
                             cycle of the last W beat of the burst before it
============================ ===================================================

Line requests
-------------

A burst is split into line requests, one per line it touches, issued in address order.
A WRAP write burst that starts inside a line is the exception. Its first line is issued
last, together with the wrapped beats. A WRAP read burst that starts inside a line and
whose window is larger than a line issues its first line first, and ``arready`` stays
low until the beats of that first line have been sent. The wrapped beats return the data
of the first access to that line.
A write line is assembled with its byte mask before it is issued, so a line request
never waits for the engine's W channel. A read burst returns its beats in burst order.
The port returns read data through its 4 return slots. One slot is always kept for the
line that is next in R order, so the oldest line can always leave.

Within one port, at most one line request per line is in flight, and two line requests
of the port to one line are performed in the order in which the port formed them. A
write line is formed in the first cycle in which both its AW and its last beat have been
accepted, and the first line of a read burst in the cycle in which its AR is accepted. A
read accepted before a write line to its first line is formed (for example in the cycle
of the AW, with the last beat later) is therefore performed first and returns none of
that write's bytes. When the AR is accepted in the cycle in which the write line is
formed, the order of the two is free. The later lines of a read burst are formed in the
following cycles, one per cycle while the port has free entries, so their order against
a write line of the port formed after the AR is free. B is sent when every line of the
write burst is done, and BRESP is SLVERR when any line failed.

The writes of one port to one line are therefore performed in W order, whatever their
IDs. Once the B of the later write has been sent, no read sees the bytes of the earlier
write that it replaced, even while the B of the earlier write is still held behind older
writes of its ID.

Atomics
-------

Atomics are single-beat INCR transactions (``len`` = 0) contained in one line.
AtomicStore, AtomicLoad and AtomicSwap are aligned to their data size. An AtomicCompare
is aligned to its inbound size (half the outbound), and its compare value lies in the
lanes of its address, as AXI5 defines. ``atop`` is decoded as in the table below.

============ ========================= ==================== =========================
``atop``     Operation                 Sizes (bytes)        Response
============ ========================= ==================== =========================
00_xxxxxx    not atomic
01_e_ooo     AtomicStore               1, 2, 4, 8           B
10_e_ooo     AtomicLoad                1, 2, 4, 8           R (old value) and B
110000       AtomicSwap                1, 2, 4, 8           R (old value) and B
110001       AtomicCompare             2, 4, 8, 16, 32      R (old value) and B
                                       outbound
============ ========================= ==================== =========================

Bit ``e`` selects big-endian operands. ``ooo`` selects ADD (0), CLR (1), EOR (2),
SET (3), SMAX (4), SMIN (5), UMAX (6) and UMIN (7). An atomic to a line held I or S is
obtained with RdOwn and executed after the fill. Atomics ignore ``cache`` and always
allocate, except in no-allocate mode (section 7), where they wait for the end of the
flush. An atomic of a partition whose PART_WAYMASK is 0 is performed when it hits a line
held E or M. One that finds its line I or S has no way to install it in, so it is
answered SLVERR (R and B where the operation returns data) without a host request and
leaves the line as it is. Such a partition should therefore not issue atomics. An atomic
with another size, a length above 0, a misaligned address or a FIXED or WRAP burst is
answered SLVERR and not performed. Where the operation returns data, it gets one R beat,
with SLVERR and RLAST, whatever its length.

Host channels
=============

Channels and messages
---------------------

The six channels carry one message per cycle each. A message is valid for exactly one
cycle and is consumed in that cycle, with no ready signal. Every bit of a D2H message is
0 or 1 in the cycle in which it is valid. D2H Req, D2H Rsp and D2H Data are not ordered
against each other, so a request for a line can reach the host before the answer to an
earlier snoop of that line.

============================ ===== =============== ====================================
Signal                       Dir   Type            Meaning
============================ ===== =============== ====================================
``d2h_req_valid``            out   bit             D2H Req message valid
``d2h_req``                  out   ``d2h_req_t``   device request
``d2h_req_credit_return``    in    bit             one D2H Req credit returned
``d2h_rsp_valid``            out   bit             D2H Rsp message valid
``d2h_rsp``                  out   ``d2h_rsp_t``   snoop response
``d2h_rsp_credit_return``    in    bit             one D2H Rsp credit returned
``d2h_data_valid``           out   bit             D2H Data message valid
``d2h_data``                 out   ``d2h_data_t``  pulled or snooped line
``d2h_data_credit_return``   in    bit             one D2H Data credit returned
``h2d_req_valid``            in    bit             H2D Req message valid
``h2d_req``                  in    ``h2d_req_t``   snoop
``h2d_req_credit_return``    out   bit             one H2D Req credit returned
``h2d_rsp_valid``            in    bit             H2D Rsp message valid
``h2d_rsp``                  in    ``h2d_rsp_t``   GO, WritePull, GO_WritePull
``h2d_rsp_credit_return``    out   bit             one H2D Rsp credit returned
``h2d_data_valid``           in    bit             H2D Data message valid
``h2d_data``                 in    ``h2d_data_t``  line for a device read
``h2d_data_credit_return``   out   bit             one H2D Data credit returned
============================ ===== =============== ====================================

The fields of every message are given in the next table, most significant first.

================ =============== ======= ===============================================
Message          Field           Bits    Meaning
================ =============== ======= ===============================================
``d2h_req_t``    ``opcode``      4       ``d2h_req_opcode_e``: RdCurr 0, RdShared 1,
                                         RdOwn 2, RdAny 3, RdOwnNoData 4, ItoMWr 5,
                                         WrCur 6, WrInv 7, CLFlush 8, CleanEvict 9,
                                         DirtyEvict 10, CacheFlushed 11
\                ``cqid``        12      ``[11]`` kind (0 tracker, 1 eviction entry),
                                         ``[10:0]`` index. CacheFlushed uses a tracker.
\                ``addr``        46      line address ``paddr[51:6]`` (0 for
                                         CacheFlushed)
``d2h_rsp_t``    ``uqid``        12      the snoop's ``uqid``
\                ``prior_state`` 2       ``mesi_e`` (I 0, S 1, E 2, M 3) before the
                                         snoop
\                ``final_state`` 2       ``mesi_e`` after the snoop
\                ``fwd_data``    1       a D2H Data message with the line follows
``d2h_data_t``   ``uqid``        12      ``uqid`` of the pull, or of the snoop that
                                         forwarded the line
\                ``data``        512     the line, byte 0 in bits ``[7:0]``
\                ``byte_en``     64      all ones, except the engine's byte mask for
                                         WrInv
\                ``stale``       1       the host must discard the data (see Write pulls and the stale flag)
``h2d_req_t``    ``opcode``      2       ``h2d_snp_opcode_e``: SnpData 0, SnpInv 1,
                                         SnpCur 2
\                ``uqid``        12      host tag, returned in D2H Rsp and snoop data
\                ``addr``        46      line address
``h2d_rsp_t``    ``opcode``      2       ``h2d_rsp_opcode_e``: GO 0, WritePull 1,
                                         GO_WritePull 2
\                ``state``       3       ``go_state_e``: I 0, S 1, E 2, M 3, Err 4.
                                         Ignored for WritePull, I or Err for
                                         GO_WritePull
\                ``cqid``        12      the tracker or eviction entry named by the
                                         request
\                ``uqid``        12      host tag of a pull, returned in D2H Data
``h2d_data_t``   ``cqid``        12      the tracker of the read
\                ``data``        512     the line
================ =============== ======= ===============================================

Credits
-------

Each D2H channel has a credit counter in the block. It is zero after reset, counts up
by one in every cycle in which the channel's ``*_credit_return`` is high (up to 64), and
counts down by one for every message sent. A D2H message is sent only when the counter
is above zero. A message and a credit return in the same cycle leave the counter
unchanged. The link must not return a credit that would take a counter above 64.

Each H2D channel has a buffer in the block: 16 entries for H2D Req, 4 for H2D Rsp and 4
for H2D Data. After reset the block raises ``*_credit_return`` for one cycle at a time,
in consecutive cycles, until it has returned its whole buffer depth, and then once for
every entry freed. The host sends a message only when it holds a credit. Each H2D Rsp
and H2D Data credit is returned within 2 cycles of its message, whatever the engines do.
The one exception is a host that sends on the channel in every cycle from the first
cycle in which it holds a credit after reset. Its credits are returned 3 cycles after
their messages until it leaves a cycle without a message. An H2D Req entry is held until
the snoop's D2H Rsp has been sent and its forwarded data, if any, has left on D2H Data.
While the host withholds D2H Data credits, H2D Req credits therefore stop once 16 snoops
are waiting, and no snoop data is lost.

After a reset the link returns D2H credits only from the first cycle in which the block
raises any of ``h2d_req_credit_return``, ``h2d_rsp_credit_return`` and
``h2d_data_credit_return``, and it may return them in that cycle. The block raises them
from the cycle given in section "Clock and reset". A D2H credit returned before that
cycle, including every one returned while ``rst_n`` is low, is ignored. The block does
not count it and does not log it, so the credit is lost, and the return is a link
protocol error.

Requests to the host
--------------------

Every device request names its tracker or eviction entry in ``cqid``, and every H2D Rsp
and H2D Data names it back, so GO and data pair by index and may arrive in either order
or in one cycle.
The request is chosen from the engine access and the line state as in the table below.

====================================== =========== ======================================
Engine access                          Line state  D2H request
====================================== =========== ======================================
read, allocating                       I           RdShared, or RdAny when the
                                                   partition's ``read_any`` is set
read, non-allocating                   I           RdCurr, line not cached
read                                   S, E, M     none (hit)
write, allocating, partial line        I or S      RdOwn
write, allocating, all 64 bytes        I or S      RdOwnNoData
write (any)                            E, M        none, line becomes M
write, non-allocating, all 64 bytes    I           ItoMWr, or WrCur when the partition's
                                                   ``write_cur`` is set
write, non-allocating, partial line    I           WrInv with the byte mask
write, non-allocating                  S           S copy dropped, then as I
atomic                                 I or S      RdOwn, then executed in the cache
victim of an allocation                S           none (dropped silently)
victim of an allocation                E           CleanEvict
victim of an allocation                M           DirtyEvict
flush by address                       any         line evicted as a victim, then CLFlush
end of flush-all                                   CacheFlushed
====================================== =========== ======================================

A "line" in this table is the part of one burst that falls in one line. The D2H
requests of one bank leave in allocation order. Requests of different banks, and
evictions against tracker requests, are not ordered.

A line has at most one live tracker request, CLFlush included, and at most one eviction
entry. No tracker request other than CLFlush is sent for a line while it has an eviction
entry. A tracker or eviction entry is named by a new request only after its previous
request has finished, that is, after its GO (none for RdCurr) and every H2D Data and
pulled D2H Data message that its outcome in section "GO outcomes" calls for.

GO outcomes
-----------

The host answers each request as in the table below. "Data" is H2D Data naming the
tracker. A read request (RdShared, RdAny, RdCurr, RdOwn) always receives exactly one
H2D Data message, also with GO-I and GO-Err, and its tracker (a read tracker) is held
until both GO and data have arrived.

================================ ================= =========================================
Request                          GO                Result at the engine and in the cache
================================ ================= =========================================
RdShared                         S                 line installed S; the read is served
RdAny                            S, E, M           line installed in that state
RdCurr                           no GO             data returned once, OKAY, not cached
RdOwn, RdOwnNoData               E, M              line installed, the write or atomic is
                                                   performed, line M
RdShared, RdAny                  I                 data returned once, OKAY, not cached
RdShared, RdAny                  Err               all-ones data with SLVERR, not cached
RdOwn, RdOwnNoData (write)       I                 S copy dropped; the write is sent again
                                                   on the same tracker as WrInv with its
                                                   byte mask, or ItoMWr for a full line;
                                                   B OKAY after that pull and GO
RdOwn, RdOwnNoData (write)       Err               SLVERR, nothing written, S copy dropped
RdOwn (atomic)                   I, Err            SLVERR, no update, S copy dropped
ItoMWr, WrCur, WrInv             GO_WritePull, or  data sent on the pull; B OKAY after GO
                                 GO-I and          and pull
                                 WritePull in
                                 either order
ItoMWr, WrCur, WrInv             Err               no data sent, B SLVERR
CleanEvict                       GO-I              entry freed, no data
CleanEvict                       GO_WritePull      data sent, entry freed
DirtyEvict                       GO_WritePull, or  data sent, entry freed after GO and pull
                                 GO-I and
                                 WritePull
CleanEvict, DirtyEvict           Err               no data sent, entry freed; a DirtyEvict
                                                   line is dropped, counted in
                                                   ``DROP_COUNT`` and IRQ bit 4
CLFlush, CacheFlushed            I or Err          flush command ends
================================ ================= =========================================

A GO_WritePull with state Err sends no data and is otherwise a GO-Err. DROP_COUNT counts
every DirtyEvict answered GO-Err whose pull data has not been sent, also when a snoop has
forwarded the line. An atomic leaves its line M, also when its compare fails.

A write re-issued after GO-I is not cached, and its second GO is a normal GO for a WrInv
or ItoMWr. On GO-I or GO-Err the primary gets its single result and requests merged into
the tracker go back to their ports as new requests (section "Secondary merges"). A GO
state that the request does not allow is a host protocol error (see Host protocol
errors). A read tracker with a disallowed GO state completes as if it had GO-I, so
RdShared with GO-E returns its data once and does not cache it, and RdOwn with GO-S sends
its write again or fails its atomic as in the GO-I rows above. For any other request
the GO is dropped, and the request waits for a GO that it allows. A read that finds no
return slot when non-cacheable data arrives has the data discarded, its tracker freed,
and goes back to its port as a new request, which sends a new D2H request.

After the fill of a cacheable read the read is answered from the fill data when its port
has set a return slot aside for it. Otherwise the line is kept for the read, which is
re-presented and served as a hit. No other allocation takes a kept line before its read
is served, with these exceptions:

* A snoop that was waiting for the same line is served first.
* A line kept for a read whose port has held R (a line valid on R without a handshake
  in each of the last 1,024 cycles) is an ordinary victim while R stays held.
* When every way that a request may allocate is pending or kept, and a line is kept for
  a port whose oldest read or atomic still waits for its data, the requesting port's
  oldest atomic may take that line.

A read that finds its line gone is a new request and sends a new D2H request. When every
way that a request may allocate is pending or kept, one of them kept, an allocating
write is sent as a non-allocating write (WrInv, or ItoMWr or WrCur for a full line), and
a port's oldest read that waits for its data is sent as RdCurr when a line of the set is
kept for a port whose oldest line also waits. Other requests wait for a way. In these
rules a port's oldest line is its oldest read or data-returning atomic whose last R beat
has not yet been presented, whether the engine has taken that beat or not. It waits for
its data until it is served, also while its line is kept for it.

Secondary merges
----------------

A request to a line whose tracker still waits for the host is merged into that tracker
instead of sending a second D2H request, when the table below allows it. The merged
request must be of the tracker's partition and must be one that would allocate (an
allocating read or write of a partition not in no-allocate mode, or an atomic). Other
requests, non-allocating ones and those of another partition included, wait for the
tracker's release and then start again. A tracker takes no merges once its GO and data
are complete or a snoop waits on it, and holds at most one request per port. A request
needs a partition tracker credit to enter the pipeline even when it then merges, and the
credit is returned as soon as it merges, so a partition with no credit left merges
nothing until one of its trackers is freed. A merged request that is served by its
tracker after the fill takes no credit, like the primary, so it completes even while
every credit of its partition is held. A request that goes back to its port is a new
request and needs a credit again.

=================== ========================= =========================
Tracker request     Reads                     Writes and atomics
=================== ========================= =========================
RdShared, RdAny     merged                    wait for the release
RdOwn, RdOwnNoData  merged                    merged
any other           wait for the release      wait for the release
=================== ========================= =========================

After the fill the primary request is served first and the merged requests after it,
each in its port's turn. A read merged into an RdOwnNoData or RdOwn tracker therefore
returns the line with the primary's write. The tracker keeps the line until every
merged request has been served or has gone back to its port, so one D2H request serves
the whole group. Merged requests go back to their ports as new requests, which then
send a new D2H request or merge into the new tracker of another request that went back
with them, when:

* the GO is I or Err (the primary gets its one result, OKAY data or all ones with
  SLVERR, and nothing is cached),
* a snoop was waiting on the tracker when the primary was served, in which case only the
  primary is performed before the snoop is answered, and the merged requests are
  performed after it,
* the primary write is sent again after GO-I, or
* a merged read finds no free return slot in its port.

Snoop outcomes
--------------

Snoops to one line are answered in arrival order. Snoops to different lines may be
answered in any order. A snoop to a stable line is answered as in the table below, as
prior state, final state and forwarded-data flag.

============ ===================== ===================== ===================== =====================
Snoop        I                     S                     E                     M
============ ===================== ===================== ===================== =====================
SnpData      I, I, no (RspIHitI)   S, S, no (RspSHitSE)  E, S, no (RspSHitSE)  M, S, yes (RspSFwdM)
SnpInv       I, I, no (RspIHitI)   S, I, no              E, I, no              M, I, yes (RspIFwdM)
SnpCur       I, I, no (RspIHitI)   S, S, no              E, E, no              M, S, yes (RspSFwdM)
============ ===================== ===================== ===================== =====================

When the line is in transit the snoop is answered as in the next table.

==================================================== ======================================
Snoop finds                                          Answer
==================================================== ======================================
a tracker with GO-S, GO-E or GO-M whose address is   waits until the tracker releases the
not released                                         address (fill done and, for a write or
                                                     atomic, the write done), then answered
                                                     from the new state
a tracker without GO                                 answered from the cache state: I for a
                                                     miss, S for an S line being upgraded
a tracker with GO-I or GO-Err                        I, I, no (RspIHitI) for every snoop
                                                     type, and the S copy of an upgrade is
                                                     dropped
an eviction entry before its GO                      answered from the entry state by the
                                                     stable table; dirty data forwarded from
                                                     the entry once; the entry takes the
                                                     final state
an eviction entry after its GO                       I, I, no
==================================================== ======================================

A snoop that follows the GO-E or GO-M of a write's RdOwn therefore sees the write: the
line is M when it is answered, and SnpInv is answered M, I, with data (RspIFwdM). A GO
and a snoop to one line that reach the block in the same cycle are ordered GO first.

After GO-I or GO-Err the host counts the device's copy as gone and can grant the line to
another agent without a snoop. A snoop ordered after such a GO is therefore answered as
a line in state I, also when the tracker is a merged group or a write about to be sent
again as WrInv or ItoMWr. The S copy of a line being upgraded is dropped no later than
that answer. Until the tracker's fill its pending way serves no hit, and the fill leaves
the way I.

When the snoop forwards data, D2H Rsp and D2H Data are sent independently, in either
order. Snoop data has priority over pull data on D2H Data.

An eviction entry can be snooped before its CleanEvict or DirtyEvict has been sent, so
the snoop's D2H Rsp and data can reach the host ahead of the eviction request. The
request keeps the opcode given by the victim's state, and its pull data is stale as
described in section "Write pulls and the stale flag".

Write pulls and the stale flag
------------------------------

Write data reaches the host only on a pull (WritePull or GO_WritePull), as a D2H Data
message that carries the pull's ``uqid``. Non-allocating write data waits in one of 32
write-pull slots, and victim lines wait in one of 16 eviction entries. Each entry and
slot is held for the host's round trip, from the D2H request to the pull data (and the
GO for an eviction), so their number sets the ceilings of the write-back and write-pull
throughput given in section "Limits".

The ``stale`` flag is set on the pull data of an eviction entry that a snoop reached
before the entry's GO, when that snoop forwarded the data or left the entry in state I.
The host has then already received the line (or the line was clean and invalidated) and
must discard the pulled data. In every other case ``stale`` is 0.

Host protocol errors
--------------------

The messages in the table below are host protocol errors. Each is counted in
``PROTO_ERR_COUNT`` and sets IRQ bit 2, and the first one after reset is logged in
``PROTO_ERR_LOG``, which then holds until reset.

===================== ==== ===================================================================
``proto_err_e``       Code Case
===================== ==== ===================================================================
``ProtoGoIdle``       0    GO or GO_WritePull naming an idle tracker or eviction entry
``ProtoGoTwice``      1    a second GO for one request
``ProtoGoState``      2    a GO state the request does not allow, including any GO for RdCurr
``ProtoDataIdle``     3    H2D Data naming an idle tracker
``ProtoDataNoData``   4    H2D Data for a request without data (RdOwnNoData, writes, CLFlush)
``ProtoPullRead``     5    WritePull naming a read tracker
``ProtoPullIdle``     6    WritePull naming an idle tracker or eviction entry, or a second pull
``ProtoDataTwice``    7    a second H2D Data for one tracker
===================== ==== ===================================================================

A CleanEvict ends at a GO without a pull (GO-I or GO-Err), so a WritePull that follows
that GO, in the next cycle or later, names an idle entry. A GO_WritePull that repeats
both the GO and the pull of its request is logged as ``ProtoGoTwice``.

The offending message is dropped and its H2D credit is returned, except that a
disallowed GO state for a live read tracker completes it as GO-I (section "GO outcomes")
so that nothing waits forever. Errors on H2D Rsp and H2D Data in one cycle are both
counted, and either of them can be the one logged.

Host obligations
----------------

The protocol checks of section 11 assume a host that keeps the rules below.

* A GO for a line is observed before a snoop to that line sent later: a snoop does not
  reach the block ahead of an earlier GO to the same line.
* The host sends at most one snoop per line at a time, and no pull for a line while a
  snoop to it is outstanding.
* The host holds a new device request to a line until the pulled data of its earlier
  write to that line (write-back or non-allocating write) has arrived.
* Every read request receives one H2D Data message, all ones with GO-Err.
* RdShared is answered with GO-S (or GO-I or GO-Err).

APB4 registers and interrupt
============================

Signals
-------

The register port is an APB4 completer with a 12-bit byte address.

================= ===== =========================================================
Signal            Dir   Description
================= ===== =========================================================
``apb_psel``      in    select
``apb_penable``   in    access phase
``apb_pwrite``    in    write
``apb_paddr``     in    byte address, bits ``[1:0]`` ignored
``apb_pwdata``    in    write data
``apb_pstrb``     in    byte strobes; a register byte is written only with its strobe
``apb_pprot``     in    ignored
``apb_pready``    out   transfer done; 0 in reset and until the first cycle given
                        in section "Clock and reset", then 1 in the access phase
                        (no wait states)
``apb_prdata``    out   read data
``apb_pslverr``   out   1 for an address at or above 0x800
``irq``           out   level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
================= ===== =========================================================

Register map
------------

The registers are 32 bits wide. Unlisted addresses below 0x800 read 0 and ignore
writes. Addresses from 0x800 up read 0, ignore writes and answer PSLVERR. ``n`` is a
partition (0 to ``NumPartitions``-1) and ``p`` a port. Registers of absent partitions
read 0. Fields of absent ports read 0 and ignore writes.

============== ==================== =========== ============================================
Offset         Name                 Reset       Fields
============== ==================== =========== ============================================
0x000          ID                   RO          [31:0] 0x44434F48 ("DCOH")
0x004          VERSION              RO          [15:0] 0x0100
0x008          CONFIG               RO          [3:0] NumPorts, [7:4] NumPartitions-1,
                                                [15:8] NumTrackers/2,
                                                [23:16] CapacityKib/4
0x010          PORT_PART            0           port ``p`` partition in [4p+2:4p]
0x014          WRR_WEIGHT_LO        0x01010101  port ``k`` (0 to 3) weight in [8k+7:8k]
0x018          WRR_WEIGHT_HI        0x01010101  port ``4+k`` weight in [8k+7:8k]
0x020          IRQ_STATUS           0           W1C. [0] uncorrectable ECC, [1] correctable
                                                ECC, [2] host protocol error, [3] flush done,
                                                [4] dirty line dropped on GO-Err
0x024          IRQ_ENABLE           0           same bits as IRQ_STATUS
0x030          FLUSH_CMD            0           W. [1:0] ``flush_cmd_e``, [6:4] partition
                                                (FlushPartition only). A write starts a
                                                flush, ignored while busy
0x034          FLUSH_ADDR_LO        0           [31:6] ``paddr[31:6]``
0x038          FLUSH_ADDR_HI        0           [19:0] ``paddr[51:32]``
0x03C          FLUSH_STATUS         0           RO. [0] busy, [1] last flush done
0x040          ECC_CE_COUNT         0           RO. correctable errors, saturating
0x044          ECC_UE_COUNT         0           RO. uncorrectable errors, saturating
0x048          ECC_UE_ADDR_LO       0           RO. first UE line, ``paddr[31:6]`` in [31:6]
0x04C          ECC_UE_ADDR_HI       0           RO. [19:0] ``paddr[51:32]``, [31] valid
0x050          PROTO_ERR_COUNT      0           RO. host protocol errors, saturating
0x054          PROTO_ERR_LOG        0           RO. first error: [2:0] ``proto_err_e``,
                                                [27:16] ``cqid``, [31] valid
0x058          DROP_COUNT           0           RO. DirtyEvict lines dropped on GO-Err,
                                                saturating
0x100+0x10n    PART_WAYMASK(n)      0xFF        [7:0] ways the partition may allocate
0x104+0x10n    PART_TRK(n)          see note    [7:0] tracker reserve, [23:16] pool cap
0x108+0x10n    PART_EVICT(n)        0           [4:0] eviction entries reserved,
                                                [13:8] write-pull slots reserved
0x10C+0x10n    PART_POLICY(n)       0           [0] ``read_any``, [1] ``write_cur``
0x400+0x40n+8k PART_COUNTER(n,k)    0           RO. k: 0 hits, 1 misses, 2 snoops,
                                                3 evictions, 4 tracker-full cycles.
                                                [31:0] at +0, [47:32] in [15:0] at +4
============== ==================== =========== ============================================

PART_TRK resets to reserve 0 and pool cap ``NumTrackers``. The reset values of
WRR_WEIGHT_LO and WRR_WEIGHT_HI are those of an eight-port build. A 2-port build reads
WRR_WEIGHT_LO as 0x00000101 and WRR_WEIGHT_HI as 0 after reset. A reading of a counter's
low word latches its high word, so a read of +0 followed by +4 gives one consistent
48-bit value. Writes to read-only registers are ignored without an error.

Partition settings
------------------

Each port belongs to the partition in PORT_PART, which must name a present partition
(the result of naming another is not specified). A partition allocates lines only in the
ways of its PART_WAYMASK (a mask of 0 makes all its accesses non-allocating). Hits are
served in any way. A partition may hold its reserved trackers plus trackers from the
shared pool (``NumTrackers`` minus the sum of all reserves) up to its pool cap. A
reserve is never lent to another partition, so requests within it do not wait while
other partitions hold the whole pool. Every new engine request takes a tracker credit of
its partition to enter the pipeline, hits included, and one that needs no tracker gives
the credit back at its outcome. The hits of a partition therefore wait while another
partition's misses hold the whole pool, and only a tracker reserve, or pool caps that
leave the partition part of the pool, keep them apart. Eviction entries and write-pull
slots are handed out the same way from their reserves and the unreserved rest. The
reserves of all partitions must not sum above ``NumTrackers`` trackers, 16 eviction
entries or 32 write-pull slots, and the result of larger reserves is not specified.
A partition needs trackers for all its requests, eviction entries for the E and M lines
it owns, and write-pull slots for its non-allocating writes. A setting that leaves a
partition none of a kind it needs, from its reserve or from the unreserved rest, is not
allowed, because those requests would wait without end. Examples are a reserve of 0
while the other partitions' reserves of that kind sum to the total, and a tracker
reserve and pool cap both 0.

An eviction entry is charged to the partition
that owns the victim line, which is not the requester when partitions share ways. A
cacheable miss with an E or M victim therefore waits until that owner can take an entry,
whatever the requester holds. A write-pull slot is charged to the requesting partition.
A request with no tracker credit waits in the arbiter. A weight of 0 is treated as 1.
Weights can be written under traffic and take effect for the next arbitration round. The
other settings must be changed only while the affected ports are idle and no flush is
busy, and the result of changing them at another time is not specified.

Counters count per partition of the requester for hits and misses, of the line's owner
(the partition that allocated it) for snoops and evictions, and per partition for
tracker-full cycles. A snoop counts for the owner only when it finds the line in a way
of the cache, installed or waiting for its fill, and a snoop that waits for a tracker
counts once, when it is answered. A snoop of an absent line, of a line in the eviction
buffer, or of a line whose tracker has had GO-I or GO-Err is not counted. A line request
counts one hit when it is served from the line as held (a read of a line held S, E or M,
or a write or atomic to a line held E or M) and otherwise one miss, an upgrade from S
included, and a miss counts nothing more when it is served after its fill. How a request
that merges, or that waits and is presented again, is counted is not specified. A
partition counts one tracker-full cycle in each cycle in which at least one of its
requests waits for a tracker credit, however many wait. An eviction is an E or M line
moved to the eviction buffer, as the victim of a miss or by a flush, and an S line that
is dropped is not counted. A miss that evicts a line of another partition counts the
miss for the requester and the eviction for the owner. The counters saturate at the
maximum value.

Arbitration
-----------

Each bank serves one lookup per cycle. A snoop always has the first claim on its bank.
The ports share the remaining lookups by weighted round-robin, and every lookup a
port's operation takes counts against that port's weight: new line requests, requests
presented again after parking, and the writes and atomics performed for the port after
a fill. Within a port, an operation performed after a fill goes ahead of a new request.
A flush operation takes a lookup only when no port in that bank is owed one under its
weight, so a flush walk never takes a neighbour's share, and it still progresses. A
snoop or flush operation that waits for its bank holds back the bank's partial writes
and atomics until it is served, because their RAM writes would otherwise keep both way
groups busy. A snoop that no older write or atomic to its line holds therefore takes
its lookup within 6 cycles of reaching the bank. A flush operation (one lookup of a
flush walk, of a flushed line or of its CLFlush) that no older write or atomic to its
line holds takes its lookup within 6 cycles in which its bank serves no snoop, installs
no line from the host and serves no port owed a lookup. Without snoops and host fills
in the bank, a flush operation thus waits at most 6 + W cycles, where W is the
sum of the port weights (a weight of 0 counted as 1), which is 14 cycles with eight
ports at weight 1. A port that cannot use a lookup (its line is still being written by
an older operation, its way group's RAM port is busy, or a waiting snoop or flush
operation holds its partial write or atomic back) keeps its share. A port waiting for a tracker credit does not delay the
other ports, and a port that has used its share is still served when no port owed a
lookup is waiting in the bank. Such extra lookups are deducted from the port's share in
the next rounds.

Writes and atomics of different ports to the same line keep their age order once the
line has held one of them back. A new write or atomic (not one performed after a fill)
that a write to its line has held back, or that has waited for an older one under this
rule, is kept until it is picked. A new write or atomic waits while an older one of another
port to the same line holds its tracker credit and is kept or has some of its share
left.

A kept write or atomic is owed a lookup while its port has some of its share left. One
that finds no share left when the shares are renewed is owed a lookup until it is
picked, and the shares are not renewed again before then. Owed kept writes and atomics
take their lookups ahead of the other ports, oldest first. Their lookups are charged to
the port's share like any other. A port therefore takes a lookup beyond its share in
this way at most once per renewal, only while it already owes its whole share, and pays
it back in the next rounds.

When a partition has fewer free tracker credits than ports waiting for one, the
credits go to its waiting ports in proportion to their weights. Credits a port takes
while the partition has enough are deducted from its later credit share. Operations performed
after a fill never need a credit, so they complete while other ports of the partition
wait for one.

Shares under load
-----------------

Partition isolation and fair sharing are measured with the setups in the table below.

================= ========================================================================
Run               Setup and bound
================= ========================================================================
Isolation (A3)    Partition B, with way mask 0xF0 and a tracker reserve of 8, is ports 6
                  and 7 at weight 4, reading 16 resident lines (four per bank) with at
                  most eight reads outstanding per port. Partition A is ports 0 to 5
                  with way mask 0x0F and weight 1. B is measured alone, then while ports
                  0 to 3 stream distinct-line misses and ports 4 and 5 run the
                  false-sharing ping-pong on two lines against the host CPU. The
                  settings are the same in both runs. B's p99 read latency and its
                  completed reads per cycle must stay within 10% of the figures measured
                  alone.
Fairness (A4)     Eight ports at weight 1, then ports 0 to 3 at 4:2:1:1, each once with
                  distinct-line misses in one partition capped at 48 trackers (host
                  answering in 144 cycles) and once with partial-line write hits to 32
                  lines of one bank. Each port's
                  completions over 200,000 cycles must be within 5% of its weighted
                  share of the total.
Credit shares     Ports 2 to 5 at 4:2:1:1 in one partition capped at 8 trackers stream
                  distinct-line misses (host answering in 144 cycles), so the partition
                  runs short of credits. Each port's completions over 60,000 cycles must
                  be within the A4 bound of its weighted share.
Flush beside      The A3 setup, with partition A holding 64 lines and sending nothing. B
hits              is measured alone, then while A is flushed with FlushPartition back to
                  back. B's p99 read latency must stay within the A3 bound of the figure
                  measured alone.
Interlock beside  Ports 0 and 1 at weight 4 and way mask 0x0F write parts of the same two
a flood           lines of one bank, so each waits on the other's read-modify-write. Ports
                  2 to 7 at weight 1 and way mask 0xF0 read 16 resident lines of the same
                  bank. The writes completed by ports 0 and 1 per cycle over 20,000 cycles
                  must stay within the A3 bound of the figure without the reads.
Tag writes        Ports 0 to 6 at weight 1 read resident lines of one bank in way group
                  0. Port 7 at weight 8 then streams misses into way group 1 of the same
                  bank, each of which writes a tag and takes two lookups. The bank's
                  lookups per cycle over 20,000 cycles must not fall by more than 0.02
                  against the figure without the misses.
================= ========================================================================

Interrupt
---------

``irq`` is high while any bit of IRQ_STATUS is set with its IRQ_ENABLE bit. A status
bit is set by its event in any cycle and cleared by writing 1. An event in the same
cycle as the clearing write leaves the bit set.

Maintenance
===========

A flush is started by writing FLUSH_CMD while FLUSH_STATUS.busy is 0. Busy reads 1 from
the cycle after the write until the flush ends, when ``last flush done`` and IRQ bit 3
are set. ``last flush done`` is cleared by the next command. FLUSH_ADDR must be written
only while busy is 0, and the result of writing it during a flush is not specified. The
partition field of FLUSH_CMD is used by FlushPartition only, which must name a present
partition (the result of naming another is not specified). FlushAddr and FlushAll ignore
the field. The three commands are given in the table below.

================== ========================================================================
Command            Behaviour
================== ========================================================================
FlushAddr (1)      The line at FLUSH_ADDR is evicted if present (E and M through the
                   eviction buffer, S dropped). Then CLFlush is sent for it, after the
                   line's eviction entry is released and while the line is invalid.
                   Engine accesses to the line wait from the command until the flush
                   ends, so the line is not fetched again. The flush ends at the
                   CLFlush GO.
FlushPartition (2) The partition enters no-allocate mode. When the trackers that were live
                   at the start have released, every set and way is visited and each line
                   owned by the partition is evicted as for FlushAddr, but with no
                   CLFlush. The flush ends when the walk is done and each of its
                   evictions has had its GO and any pull data. No CacheFlushed is sent.
FlushAll (3)       As FlushPartition for every partition at once. When the eviction buffer
                   is empty and no line is held E or M, CacheFlushed is sent, and the
                   flush ends at its GO.
================== ========================================================================

In no-allocate mode the partition's read misses are sent as RdCurr, its write misses as
ItoMWr or WrInv, its atomics wait (they need an owned line) until the flush ends, and its
hits are served as usual. The mode ends when the flush ends. A request decided in the
mode is sent unchanged when it reaches the D2H Req channel only after the flush has ended.
An allocating read can therefore leave as RdCurr after the end. Ports are never held by a
flush.

Errors
======

The error responses are summarised in the table below.

================================== ================================= =======================
Case                               Engine response                   Record
================================== ================================= =======================
GO-Err on a read                   R all ones, SLVERR                none
GO-Err on RdOwn write or atomic    SLVERR, nothing written           none
GO-I on RdOwn atomic               SLVERR, no update                 none
GO-Err on a non-allocating write   B SLVERR                          none
GO-Err on DirtyEvict               none (no engine waits)            DROP_COUNT, IRQ bit 4
Data RAM error                     as in Data errors                 ECC_*, IRQ bit 0 or 1
Host protocol error                as in Host protocol errors        PROTO_ERR_*, IRQ bit 2
FIXED burst                        SLVERR on every R beat or on B    none
Unsupported atomic                 SLVERR (R and B where the         none
                                   operation returns data)
``size`` above 5, WRAP of another  SLVERR, nothing accessed          none
length
Exclusive access                   OKAY, exclusive write not         none
                                   performed
APB address at or above 0x800      PSLVERR                           none
================================== ================================= =======================

The R data of an unsupported request answered SLVERR (FIXED burst, unsupported atomic,
``size`` above 5 or WRAP of another length), of an atomic answered SLVERR after GO-I or
GO-Err of its RdOwn, and of an atomic that finds no way to install its line in (section
"Atomics") is not specified, but it holds no unknown bits. Every other SLVERR beat
carries the data given above.

Lines dropped on GO-Err
-----------------------

A write or atomic whose line is evicted is performed either before the eviction, in the
line that leaves, or after it, on the line fetched again by a new request. Either order
is correct, because a write whose data is complete can still wait in its port or in the
arbiter when another port's miss chooses its line as the victim. When the DirtyEvict is
answered GO-Err, a write or atomic performed before the eviction is lost with the line,
and its bytes hold the host's value from the GO-Err on. It was performed, so it is still
answered OKAY, and its B can come after the line has been fetched again when older
writes of its ID hold it. The outcomes are fixed by the rules below.

* A write whose bytes a read, a snoop or a pull returned before the GO-Err, or whose
  port had a later write to the line answered before the GO-Err, was performed before
  the eviction and is lost.
* A write answered while no new request for its line has followed the DirtyEvict was
  performed before the eviction and is lost.
* A write or atomic whose data was completed after the DirtyEvict was sent is performed
  on the line fetched again.
* An atomic returns the value of the line at the point where it is performed. One whose
  R was sent no later than the GO-Err was performed before the eviction, so R carries
  the value it was issued against and its result is lost. One whose R came later returns
  either that value, with its result lost, or the value of the line fetched again, with
  its result written there.
* Any other write, and an atomic without R, may have either outcome. A checker must
  accept both and then hold later reads to the outcome observed.

Data errors
-----------

Each 64-bit word of a line in the data RAM carries its own SECDED (72,64) code, so an
error in one bit of a word is corrected and an error in two bits is uncorrectable. Every
access that reads a line from the RAM checks all eight words of the line, whichever
bytes it uses. A full-line write does not read the line. It replaces the data and check
bits of every word, so it sees no error and removes any error the line held.

A partial write or an atomic rewrites the whole line with new check bits. It is aborted
when any word of the line holds an uncorrectable error, including a word that its byte
mask or its operand does not touch, because writing the line back would give the
corrupted word valid check bits. The engine receives SLVERR (on B, and also on R for an
atomic that returns data, which carries the old value as stored), nothing of the line
is written and the stored code words are kept. The error is counted and logged as for a
read. A later read of the line therefore finds the same uncorrectable error and is again
answered SLVERR and counted. The line state is decided before the data is checked, so
an aborted write or atomic still changes a line held E to M.

The results for each kind of access are given in the table below.

=================== =========================================== ===========================================
Access              Correctable error only                      Uncorrectable error in any word
=================== =========================================== ===========================================
Read                R OKAY with corrected data                  R SLVERR, the bad word as stored and the
                                                                other words corrected
Partial write       B OKAY, the corrected line written with     B SLVERR, nothing written
                    the new bytes
Atomic              OKAY, the corrected line written with the   B SLVERR (and R SLVERR with the old value),
                    result unless a compare fails               nothing written
Victim or snoop     line sent corrected                         line sent with the bad word as stored
data
Full-line write     no check, line replaced                     no check, line replaced
=================== =========================================== ===========================================

A read, a victim or a snoop does not write the corrected line back, so a later access
finds a correctable error again. An access counts at most one correctable and one
uncorrectable error, however many words are affected. A correctable error increments
ECC_CE_COUNT and sets IRQ bit 1. An uncorrectable error increments ECC_UE_COUNT, sets
IRQ bit 0 and, if ECC_UE_ADDR is not yet valid, logs the line address there. The log
then holds until reset. When several banks report errors in one cycle, every access is
counted, and the lowest bank's line is logged.

There is no poison path in this build. A line with an uncorrectable error that is
forwarded to the host or written back carries the stored data, and nothing marks it.

Requests that meet
==================

The table below gives the outcome wherever two requests meet on one address or
resource. "Order free" means that either order is a correct result, and a checker must
accept both and then hold later reads to the order observed.

==================================================== ====================================================
Meeting                                              Outcome
==================================================== ====================================================
two ports read one line                              both served; order free
two ports write one line                             performed one at a time in the bank; bytes written
                                                     by only one of them are never lost; for common
                                                     bytes order free
two atomics from two ports on one line               performed one after the other; each sees the
                                                     other's result or the line before it; no update lost
an atomic and a read or write from two ports on one  performed one at a time in the bank; the atomic's
line                                                 old value and the read each see all bytes of the
                                                     other's line or none of them; order free
a read and a write from two ports on one line        the read sees all bytes of the write's line or none
                                                     of them; order free
two requests of one port on one line                 one at a time, in the order the port formed them
                                                     (section "Line requests")
an AW and an AR of one port to one line accepted in  the read first when the write line's last beat
one cycle                                            is accepted in a later cycle, otherwise order free
an engine access and a snoop on one line             order free, except that a snoop reaching the block
                                                     after the GO of the access's RdOwn sees the write
GO and snoop to one line in one cycle                GO first
a miss to a line in the eviction buffer              waits until the entry is released (after its GO and
                                                     any pull), then sends a new request
a request to a line with a live tracker              merged into the tracker or waits for its release
                                                     (section "Secondary merges")
a read merged into an RdOwnNoData tracker            returns the line with the primary's full-line
                                                     write, never the data before it
a snoop to a line with a tracker holding a           waits for the release (fill and primary write done)
cacheable GO
a snoop to a line in the eviction buffer before its  answered from the entry, also before the eviction
GO                                                   request is sent; later pull data stale
a snoop and the move of its line to the eviction     answered from the line or from the entry, with the
buffer                                               same prior state; dirty data reaches the host once
                                                     (forwarded, or pulled without the stale flag)
a fill and an engine access to one line              the access waits until the fill is written
a cacheable read re-presented after its fill and a   the snoop first; the read may become a new request
snoop waiting on the same tracker
non-cacheable data with no return slot               data discarded; the request is sent again
an allocation whose allowed ways are all pending     waits for a tracker release in the bank
a victim candidate with a partial write or atomic    never chosen; the allocation waits
not yet written
a flush beside traffic                               hits continue; the partition's misses become
                                                     non-allocating; atomics wait to the end; order free
                                                     against the walk
flush by address and an engine access to that line   the access waits until the flush ends; a write
                                                     or read that a live tracker of the line performs
                                                     for its own request completes first; no request
                                                     fetches the line before the CLFlush GO
a write or atomic and the eviction of its line by    performed in the line that leaves or on the line
another request                                      fetched again; order free (section "Lines dropped
                                                     on GO-Err")
two snoops to one line                               arrival order
snoops to different lines                            order free
snoops waiting for D2H credits and engine accesses   the accesses continue (section "Limits")
to other lines
a partition out of tracker credit                    its requests wait in the arbiter; other partitions
                                                     and snoops continue
a partition out of eviction entries or write-pull    misses that evict its E or M lines, or its
slots                                                non-allocating writes, wait; other partitions
                                                     continue
a reset and traffic in flight                        every transfer abandoned (section "Clock and
                                                     reset")
==================================================== ====================================================

Limits
======

The figures that verification measures or relies on are collected in the table below.
The limits are the specification's. A bound of N cycles is met when the answer is valid
no later than N cycles after the cycle of the message or handshake that it answers.

============================================== =====================================================
Item                                           Value
============================================== =====================================================
Idle read hit, AR handshake to first R beat    at most 10 cycles
Read hit while 16 snoops wait for D2H Data     at most 100 cycles from ``arvalid`` to the last R
credits                                        beat
Write served after its fill while its port's   B within 100 cycles of the GO, and the next
next request waits for the partition's only    request's D2H request within 100 cycles of the GO
tracker credit
Streaming distinct-line reads, host at 144     at least 0.8 H2D data lines per cycle in the default
cycles                                         build. The 154-cycle tracker loop holds for an
                                               uncontended tracker, and streaming lengthens it.
Snoop answer                                   within 40 cycles of H2D Req, or of the awaited data
                                               and pending write, with D2H credits available,
                                               whatever the engines' R and B channels do
Write-back throughput, dirty victims of        at most 0.11 lines per cycle, the ceiling of 16
allocating full-line writes, GO_WritePull      eviction entries over the round trip. The block
144 cycles after each request                  sustains about 0.10 in the default build and in
                                               the 2-port, 32-tracker build.
Write-pull throughput, non-allocating          at most 0.22 lines per cycle, the ceiling of 32
full-line writes, GO_WritePull 144 cycles      pull slots over the round trip. With every slot
after each request                             in use the block sustains 0.205 in the default
                                               build and 0.196 in the 2-port, 32-tracker build,
                                               counted over 8,000 cycles after 2,000 cycles of
                                               warm-up (``pull_rate``). The slots retire in
                                               bunches, so a shorter count can give less.
Requests merged into one tracker               at most one per port
Poison                                         none; a line with an uncorrectable error is sent
                                               with its stored data
============================================== =====================================================

Bounds under contention
-----------------------

Three delays depend on what the host and the other ports do. Their bounds follow from
the rules of this specification and are given in the table below, where W is the number
of writes the port has outstanding, the write itself included, and N the number of other
ports that write the same line.

====================================== ==================================================
Delay                                  Bound
====================================== ==================================================
Merged request sent back to its port   none, as each return follows a GO-I or GO-Err of
                                       a tracker it joined, a snoop to the line or a
                                       return slot refusal of a read
Eviction request after the allocation  at most 4 cycles in which the block holds a D2H Req
of its victim                          credit and sends no D2H request
Partial write hit of a port held by    16 + W x (18 N + T + 2) cycles from AW handshake
the same-line interlock                to B, where T is the sum of the port weights (a
                                       weight of 0 counted as 1), which is ``NumPorts``
                                       at weight 1. This is 240 cycles at 8 ports of
                                       weight 1, N = 1 and W = 8.
====================================== ==================================================

A merged request goes back to its port only for the reasons listed in section "Secondary
merges", and each of them is a host answer, a snoop or a full set of return slots. The
host may answer GO-I or snoop the line again every time the request returns, so the
number of returns has no bound. Without GO-I, GO-Err and snoops to the line a merged
write never returns, and a merged read returns only while its port's return slots are
held by the R channel.

An eviction request needs a D2H Req credit and is not ordered against tracker requests,
so its delay in cycles has no bound while the host withholds credits or tracker requests
go first. It is ready within 4 cycles of the T2 that allocated the way, like a tracker
request, and the block sends a D2H request in every cycle in which it holds a credit and
has one ready. The cycles in which a credit is held and the channel is idle are
therefore bounded.

A write held by the same-line interlock waits from the pick of the older write of its
line to that write's D5, which is 9 cycles. When the write reaches the head of its
port, at most one write of its line is in flight, because the interlock lets the line be
picked only once in 9 cycles. The first write of another port picked ahead of it holds
it, and from then on every newer write of another port to the line waits for it
(section "Arbitration"), so each other port has at most one write picked ahead of it. A
write therefore meets at most N + 1 holds, which is at most 2N.

In weighted round-robin a turn gives every port its weight in lookups, so a turn takes T
lookups of a bank, the sum of the port weights (a weight of 0 counted as 1). From its
first hold until its pick the write is kept. A port takes lookups only for the request
at its head, and heads are ordered by the cycle in which they reached it. A port whose
head is older than the write has therefore taken no lookup since the write's release and
takes at most one before it. A port that has taken a lookup since the release has a
newer head, so its kept writes come after the write. If the write's port has share left
at the release, the write is owed and only older kept writes go ahead of it. Otherwise,
until the shares are renewed, each other port takes at most the rest of its share or
the one lookup of a kept write owed beyond its share, and from the renewal the write is
owed and only older kept writes go ahead of it. Either way each other port takes at most
its weight between the release and the pick, so the write is picked within T lookups of
its release. The writes of a port pass its head entry in turn, and each takes at most
the 2N holds, that turn, the request stage and 2 cycles for the port to present its next
write to the line. The constant 16 covers the write data beats, the pipeline to D5 and
B.

Protocol model
==============

Rumur models in ``dv/model`` check the protocol: the message model below, and the
pipeline and fill models that the architecture describes. ``make model`` runs them
through ``dv/model/run.sh``, which fails on any error and on a run longer than five
minutes.

Message model
-------------

``dh_msg.m`` holds a home agent with a snoop filter, a host cache, memory, the device
cache, two trackers and one eviction entry on unordered channels. The only ordering
between channels is GO before snoop. A message that its receiver does not expect is an
error. Data is two bytes, byte 0 written by the engines and byte 1 by the host CPU, and
every write stores the complement of the latest value of its byte. The properties are:
one writer or many readers across device and host, every read and every cached copy
equal to the latest write in the host's serialization, no dirty data lost or
duplicated (written-back and forwarded data must equal the latest value, and memory
must hold it whenever no cache owns the line), and a path back to idle from every state.

The model is run in two forms, with the results in the table below (3 threads).

============ ============================================ ======================= =======
Run          Scope                                        States                  Time
============ ============================================ ======================= =======
msg_line     one line, a rule that takes the way for a    23,316, exhaustive,     1 s
             miss elsewhere, GO-I and GO-Err injected     with the liveness check
msg_set      two lines sharing one way, two trackers,     3,804,695, to depth 19  117 s
             GO-I and GO-Err injected, no liveness        only
============ ============================================ ======================= =======

The two-line form cannot be explored completely within five minutes, so it is a
bounded search. It was cut from depth 21 to depth 19, because at depth 21 it ran past
the five-minute limit on a loaded machine and at depth 20 it took up to 290 s. Its
state count varies between runs with several threads. What the models leave out is listed below.

* RdShared is represented by RdAny, whose answers include GO-S, GO-I and GO-Err.
  ItoMWr and WrCur are represented by WrInv, which has the same pull path with a
  partial mask. Atomics are represented by partial writes, which take the same path.
* One engine request per line is in flight. Requests from several ports to one line,
  their merges and tracker credits are left to the pipeline model, and the return-slot
  rules to the simulation tests.
* CacheFlushed, partition flushes and ECC are not modelled.
* A stale write that differs from the latest value by an even number of writes to the
  same byte is not distinguished, because each byte holds one bit.

Decisions taken in the model
----------------------------

The decisions below were needed to make the model pass, and are part of this
specification.

1. The fill of a write or atomic primary sets the line's state but keeps its pending
   bit (``fill_state_t.keep``) until the primary has been performed, so the line cannot
   be taken as a victim in between.
2. A tracker of a read request is freed only after both GO and data have arrived, also
   with GO-I and GO-Err, because the host always sends the data.
3. A cacheable read is answered from its fill when its port holds a return-slot credit
   for it, and is otherwise served by re-presenting it after the fill, its line kept
   for it as in section "GO outcomes". If a waiting snoop, or one of the exceptions
   given there, has taken the line first, the read leaves T2 with OutRetry and no side
   effect, and its port presents it again as a new request (``replay`` = 0, taking a
   credit).
4. The fill of an RdOwn upgrade installs the H2D data and never keeps the old S copy,
   because a snoop may have invalidated the copy while the upgrade waited.
5. A snoop that hits an eviction entry before its GO sets the entry's state to the
   snoop's final state, and marks the entry stale when it forwarded data or left state I.
6. A flush by address evicts the line first and sends CLFlush only after the line's
   eviction entry has been released, so the host never sees CLFlush while it still
   records the device as owner.
7. A GO-Err on a DirtyEvict drops the line, which is the one case in which a Modified
   line is lost; the model then takes memory as the latest value.

Counterexamples
---------------

The counterexamples met while building the model are listed below, together with the
directed test that repeats each one at the top level. To confirm that every property can
fail, each of the design rules behind them was also removed from the model once, and
each removal produced a counterexample within 5,000 states.

==== ============================================================== ============================
No.  Case                                                           Test
==== ============================================================== ============================
M1   RdOwnNoData for line A fills as E and clears the pending       ``write_fill_victim``
     bit. Before the write is re-presented, a miss to line B in
     the same set takes A's way as victim and sends CleanEvict of
     a line whose data was never written. Fixed by decision 1.
M2   The check that an eviction entry holds the latest value        none (a fault of the
     also applied after the host had taken the eviction and a       model's property,
     host write followed. The property now applies only while       corrected in the model)
     the host records the device as owner.
M3   Without the park on a tracker with a cacheable GO, a           ``snoop_after_go_e``
     SnpInv after GO-E for a write is answered before the write
     and the write then finds the line invalid.
M4   Without GO before snoop, a SnpInv overtakes the GO-S of a      ``go_snoop_same_cycle``
     read; the device answers I, then installs S, and keeps a
     stale copy after the host writes.
M5   Without the stale flag, a CleanEvict pulled after a SnpInv     ``snoop_evict_before_pull``
     that already invalidated it (and a DirtyEvict after a
     SnpData that forwarded it) overwrite newer memory.
M6   Without the eviction-entry lookup, a snoop to a victim         ``snoop_evict_before_pull``
     waiting for its GO is answered I and the dirty line is lost.
M7   Freeing a tracker at GO-Err before its data arrives leaves     ``go_err_rdown_write``
     the H2D Data naming an idle or reused tracker.
M8   Keeping the S copy at the fill of an upgrade returns data      ``upgrade_snoop_race``
     that a SnpInv had invalidated while the upgrade waited.
==== ============================================================== ============================

Pipeline model
--------------

``dh_pipe.m`` models one bank cycle by cycle: the request stage of each port with the
tracker credits and their permits, the lookup lane (I, T1, T2 and the data stages up to
the read-modify-write at D5), the fill lane to F2, two trackers with their merge lists
and merge wakes, one eviction entry and one set of three ways. It has the same-line
interlock, the T2 bypasses, the way-group reservation, the rule that never evicts a way
with a read-modify-write in flight, and the merge rules with their sending back on a
snoop, GO-I and GO-Err. Its results and findings are given in the architecture document
(section "Pipeline model").
