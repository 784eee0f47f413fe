==========================================
Torrevieja-RC Microarchitecture
==========================================

1 Units
=======

Torrevieja-RC runs on one clock (``clk``) with one synchronous active-low
reset (``rst_n``). It is built from eight units. Per-port units are
instantiated once for each root port inside ``trv_top``.

The units and their jobs are listed in the following table.

============ ========== ==============================================================
Unit         Instances  Job
============ ========== ==============================================================
trv_tlrx     per port   Parses and checks the receive stream, routes each TLP, stores
                        posted payload in address lanes, owns the posted buffer
trv_ord      one        Inbound queues with epoch ordering, peer copy, transmit class
                        queues and the transmit scheduler
trv_dmaw     one        Posted writes to the AW, W and B channels of both masters
trv_dmar     one        Reads to the AR and R channels, reorder buffers, completions
trv_obreq    one        s_axi decode, outbound TLPs, tags, completion pool, timeouts
trv_fc       per port   Receive credits advertised and returned, transmit credits
trv_ctn      per port   Containment state machine and link disable
trv_regs     one        APB4 registers, shadow and active copies, root port headers
============ ========== ==============================================================

The shared definitions (field positions, widths, codes) are in
``rtl/trv_defs.vh``. Every field name used below is a macro of that file
without its ``TRV_`` prefix.

2 Conventions
=============

2.1 Streams
-----------

Every TLP stream inside the block uses the DLL stream format of the
interface specification (section 2). A TLP starts in DW 0 of its first
beat, its header is followed directly by its payload, ``last_dw`` on the
eop beat is the index of the last valid DW, and a beat moves when valid and
ready are both high. Valid never depends on ready.

2.2 Descriptors
---------------

The inbound descriptor (``IBD``, 192 bits) carries one TLP from trv_tlrx
through trv_ord to its consumer. Its fields are given in the following
table. Unused fields are zero.

=========== ============================================================
Field       Content
=========== ============================================================
ADDR        Request address (P, NP), zero for completions
LEN         Length field in DW (0 means 1024), of the TLP as received
FBE, LBE    First and last DW byte enables (requests)
RID         Requester ID (requests), Completer ID (completions)
TAG         Tag (requests and completions)
TC          Traffic class
RO, IDO, NS Attribute bits
EP          Poisoned
CLASS       P, NP or CPL
KIND        Posted kind (MEM, MSI, PEER, INTX) or non-posted kind (MRD, UR)
DEST        Posted destination: master number, or peer port with bit 2 set
HEAD, TAIL  First and last posted buffer line of the payload
NLINES      Posted buffer lines used (0 for no payload)
PD          Data credits of the TLP, ceil(LEN/4) for TLPs with data
STATUS      Completion status
BYTECNT     Completion byte count
LOWADDR     Completion lower address
INTX        INTx message: {assert, pin}
EPOCH       Epoch recorded by trv_ord (zero from trv_tlrx)
DATA        The TLP carries a payload
=========== ============================================================

A posted payload is stored in address lanes. Line k of a TLP holds the 64
bytes at ``(ADDR & ~63) + 64k`` in byte lanes ``address mod 64``, so one line
is one W beat of a burst that starts at ``ADDR & ~63``. NLINES is the number
of 64-byte blocks that the payload touches (at most 9 at 512 bytes).

The Requester ID stream of a TLP is ``RID[1:0]``.

3 Configuration and commit
==========================

trv_regs drives ``cfg_all``, the concatenation of one ``CFG`` bundle per
port (port 0 in the low bits), from the active copy. A commit of port p
copies its shadow set to its active set at one clock edge, so a unit sees
either the whole old set or the whole new set.

The commit handshake runs as follows.

1. Software requests a commit. trv_regs raises ``commit_pending`` and holds
   it until every requested port has committed.
2. While ``commit_pending`` is high, trv_tlrx (every port) and trv_obreq start
   no new routing or decode decision. Each raises ``quiesce`` when no decision
   made under the current set is still part way through its pipeline. A
   TLP or request that was decided keeps the routing it was given. Neither
   unit may wait for traffic to reach its quiesce point, because trv_tlrx
   holds back received completions while ``commit_pending`` is high.
3. trv_regs pulses ``commit[p]`` when ``commit_pending`` and every
   ``quiesce_rx`` bit and ``quiesce_ob`` are high. The active set changes at
   that edge. ``commit_pending`` falls in the next cycle unless another port
   still waits.

The commit of a port that is contained with its link up also releases it
(trv_ctn sees the same ``commit[p]`` pulse).

4 Inbound path
==============

4.1 trv_tlrx and the posted buffer
----------------------------------

Each port owns a posted buffer of 128 lines of 512 bits behind the RAM
wrapper and a next-line table of 128 entries in flops. Free lines form one
linked list (head, tail, count). A TLP takes consecutive lines from the
head of the free list, so its lines are already linked when it is stored,
and HEAD, TAIL and NLINES describe its chain. A chain returns to the free
list in one cycle by linking the free tail to its head.

The read port of the posted buffer is shared as follows.

* The write engine reads with ``pb_rd_en`` and ``pb_rd_line`` in cycle t.
  ``pb_rd_data`` holds the line in cycle t+1. ``pb_rd_next`` is the next line
  of the chain after ``pb_rd_line`` in cycle t (combinational), so a burst
  reads one line every cycle.
* The peer copy reads with ``pb_peer_rd_en`` and ``pb_peer_rd_line``. It is
  granted (``pb_peer_rd_grant``, combinational) only in cycles in which
  ``pb_rd_en`` is low, and its data appears on ``pb_rd_data`` in the next cycle.

``pb_rd_next`` and ``pb_peer_rd_next`` come from one lookup of the next-line
table at the line being read, so each is valid only in the cycles in which
its own read is made (``pb_rd_en`` high, or ``pb_peer_rd_grant`` high).

A chain is disposed of exactly once, with a one-cycle pulse of
``dw_free_valid`` (write engine, at the read of the last line) or
``pc_free_valid`` (peer copy, at the read of the last line), or by trv_tlrx
itself for messages and dropped TLPs at eop. A disposal returns its lines and
one posted header credit plus PD data credits through ``ret_ph`` and ``ret_pd``
to trv_fc in the same or the next cycle. Up to three disposals can reach one
port in one cycle. A TLP that trv_tlrx drops can claim up to 256 data
credits by its length field, so trv_tlrx returns at most 128 of its own data
credits per cycle and carries the rest into the following cycles. The sum of
the three disposals then always fits the 8 bits of ``ret_pd``.

The header is decoded in the sop cycle, from the sop beat and the active set
of that cycle, and trv_tlrx_decode holds the results until the next sop.
Every result that depends on the configuration is among them: the maximum
payload size check, the bus range check, Bus Master Enable, the MSI and
window hits, the destination, the posted and non-posted kinds and the
events known from the header. Nothing after the sop cycle reads
``cfg_all``. A commit that lands between the sop and the eop of a TLP
therefore leaves that TLP routed entirely under the old set, and the next
TLP is routed entirely under the new one. New sops are also held while
``commit_pending`` is high, so no sop decode shares a cycle with the commit
edge. The bound assertion ``a_route_held`` checks that the held routing
fields change only at a sop. The only other configuration bit on the
inbound path is the relaxed mode, which trv_ord reads once per TLP at
enqueue.

4.2 Descriptor hand-off
-----------------------

trv_tlrx presents a TLP to trv_ord on ``ibd_valid`` only after its eop beat
has passed every check, in receive order, one TLP at a time. A TLP whose
descriptor is not yet taken holds the receive stream. The next TLP to end
waits in the line stage until the descriptor register is taken, whether or
not it makes a descriptor itself, so ``s_rx_ready`` does not depend on the
completion tag check. A TLP without a descriptor that ends while the
register is full therefore waits at least one cycle. Messages, dropped
posted TLPs and events never produce a descriptor, except INTx messages
(posted, kind INTX, no payload). Every non-posted TLP produces one. A
malformed non-posted TLP gets kind DROP (value 2) and only carries its
credits through the non-posted queue. Its LEN and DATA fields are those of
the header, behind the prefix for a prefixed TLP.

Completions split in two. The payload is written to the port's completion
pool in trv_obreq as it arrives (``cpl_wr_valid``, one address-lane line per
pulse, in order) and the TLP ends with ``cpl_end_valid``. ``cpl_end_ok`` is high
only in the cycle in which trv_ord takes the completion's descriptor
(``ibd_valid && ibd_ready``). A completion that fails a check ends with
``cpl_end_ok`` low and no descriptor, and trv_obreq frees its lines.
``cpl_end_valid`` never shares a cycle with ``cpl_wr_valid``, and trv_ord
releases a completion no earlier than the cycle after its ``cpl_end``. A
completion is expected only when ``tag_pending`` has its tag index set, its
tag generation (``TAG[7:5]``) equals ``tag_gen`` of that index, and its
Requester ID is the port's own ID (bus 0, device equal to the port number,
function 0). An unexpected completion writes nothing to the pool.

4.3 trv_ord inbound
-------------------

trv_ord keeps per-port posted, non-posted and completion queues and the
epoch state described in the ordering specification. Released writes leave on
``wr0``/``wr1`` (per port, per master) with EPOCH filled in, released reads on
``np``, and released completions on ``rel`` in per-port arrival order. Released
INTx messages change the port's INTx level through ``intx_valid`` and ``intx``.
Non-posted credits return on ``ret_nph``/``ret_npd`` when a non-posted TLP
leaves its queue. A peer write is copied line by line into the target port's
transmit posted buffer and is complete for its epoch when the copy is
accepted.

Each release check of trv_ord_rx compares the entry's boundary with the
nearest busy epoch of every stream it waits on. Those distances are found
once per port from ``old`` and the nonzero epoch counts and are shared by
the six queues.

A DROP entry is not a barrier and is never shown on ``np``. It leaves the
queue by itself once it reaches the output register. Its data credits are
counted from LEN and DATA, because a malformed TLP can claim more than the
6-bit PD field holds. They are returned at most 63 per cycle, and the header
credit goes with the last part.

The epoch ring has ``TRV_EPOCHS`` slots, ``1 << TRV_EPOCH_W``, which is 32 in
the product. The formal proofs build it with ``+define+TRV_EPOCH_W=2`` (four
slots), and the trv_ord unit testbench runs at both sizes (``trv_ord_tb`` and
``trv_ord_tb_e4``). The EPOCH field of the descriptor follows the same
width.

4.4 trv_dmaw
------------

trv_dmaw takes descriptors from ``wr0`` and ``wr1``, issues AW with AWID equal to
the port number and AWUSER equal to RID, and streams W from the port's
posted buffer. It never reads one port's buffer for both masters at once.
When a B arrives it reports ``wcM_valid`` with the port, epoch and stream of
the write (one report per master per cycle). Each master keeps at most
``TRV_WR_OUTSTANDING`` writes outstanding (128). Like the epoch ring, it can
be set smaller with a ``+define+`` for the formal proofs.

B responses with one AWID return in order, so trv_dmaw_track keeps one list
per AWID through a shared table of ``TRV_WR_OUTSTANDING`` entries, each
holding the epoch and stream of a write and the entry of the next write of
its AWID. An AW takes the lowest free entry (a bit per entry and a tree of
pairs) and links it behind the tail of its AWID. A B takes the head of its
AWID, reads the entry's epoch and stream for the report in the next cycle
and frees the entry. One port can therefore hold all 128 writes of a
master.

4.5 trv_dmar
------------

trv_dmar takes released reads from ``np``, issues AR per master (ARID is the
slot number), stores R data in the master's reorder buffer and forms
completions for each port in request order on ``txc`` (header and payload as
one TLP stream per port, ``txc_ro`` on the sop beat). The Completer ID is the
port's own ID. Completions toward a port that is not running are dropped.

The unit is built from the modules in the following table.

================= ==================== ==============================================
Module            Instances            Job
================= ==================== ==============================================
trv_dmar_issue    one                  Descriptor hold per port, reservations, issue
                                       arbiter, AR engine and AR queues
trv_dmar_rob      per master           Slots, R intake, line table, reorder buffer and
                                       its read arbiter
trv_dmar_freelist per master           Free list of the 512 reorder lines
trv_dmar_cpl      per port             Request and slot queues, completion planner
trv_dmar_walk     per port and master  Line reads of planned completions, four-line
                                       buffer
trv_dmar_fmt      per port             Header queue and beat formatter
================= ==================== ==============================================

A read is taken by the round-robin issue arbiter only when its master has
free slots for every AR of the read and free lines for every 64-byte block it
touches, and when the port stays within 32 slots and 256 lines of that
master. The AR engine then emits one AR per cycle, each of at most 512 bytes,
and every AR takes the lowest free slot. Lines are popped from the free list
as R beats arrive and are recorded in a line table indexed by slot and beat.
A line returns to the free list when its data is read for a completion, and
a slot returns at the read of its last line, so both return as the data
leaves for the transmit queue. The read port of the reorder buffer is shared
by the walkers of its master, one per port, and granted round-robin, one line
per cycle.

The planner of a port takes its requests and their slots in issue order, so
the completions of a port follow its request order whichever master holds the
data. It computes each completion (MPS and RCB split, length, byte count,
lower address) one cycle ahead and launches it when every line of it has
arrived. The wait for the last line is needed because an RRESP error must be
known before the header leaves. A launch pushes the header into the
formatter's four-entry queue and the line run into the walker of the master,
which holds two runs, so the next completions are planned and launched while
the current one streams. An RRESP error launches a CA or UR header for the
remaining bytes instead, and the rest of the request is read and discarded.
UR completions and zero-length reads are answered by the planner directly,
without a slot.

A port whose completion stream is held by the transmit queue, and which has
128 or more lines arrived and not yet read, issues no new read. The held
state (``backed_up``) is set when ``txc_valid`` is high and ``txc_ready`` low,
and cleared when the planner waits for data or the port has nothing left to
send. A slow port therefore stops taking slots and lines, while a port whose
lines wait only for an earlier read of its own keeps issuing.

The read rate was limited by an earlier form of this rule, which stopped a
port at 64 parked lines whatever the reason. Lines parked behind a late
earlier read (the memory model spreads latency over 60 cycles) stopped issue,
and each stop came back as a gap in the port's completions one memory latency
later. Counts from the checker (``+DMAR_STATS``) over the 512-byte phase of
``ib_read`` on seed 1 are given in the following table, per port, in cycles out
of about 6,000 busy cycles.

============================================ ====== ====== ====== ======
Count (earlier rule)                         Port 0 Port 1 Port 2 Port 3
============================================ ====== ====== ====== ======
Issue stopped by the park limit              684    806    1031   970
Issue waiting for a free slot of the master  1478   1487   1479   1453
Completion stream held by the transmit queue 254    63     103    277
Completion rate, percent of link rate        97.5   90.8   70.0   84.4
============================================ ====== ====== ====== ======

The completion stream was rarely held by the link, so the parked lines were
lines waiting behind a late read. With the present rule the park limit did
not act in any run of the 512-byte phase. The rates on seed 1 with all four
ports reading at once are given in the following table. The first row is
``ib_read`` itself (MPS 256, 512, 512, 256 and RCB 64, 128, 64, 128 on ports
0 to 3). The other rows repeat its 512-byte phase with the settings shown and
without the golden-image reads that open the test. Unaligned reads start 36
bytes into a 64-byte block and touch nine blocks. On seeds 1 to 6 the
``ib_read`` figures of ports 1 and 2 range from 89.3 to 95.7 %.

=============================== ========= ====== ====== ====== ======
Settings                        Reads     Port 0 Port 1 Port 2 Port 3
=============================== ========= ====== ====== ====== ======
``ib_read``                     aligned   99.9   94.5   94.1   99.9
``ib_read`` settings            aligned   99.9   89.7   87.7   99.9
``ib_read`` settings            unaligned 90.5   83.3   82.7   90.6
MPS 128, RCB 128                aligned   99.9   99.9   99.9   99.9
MPS 128, RCB 128                unaligned 99.9   99.9   99.4   99.9
MPS 256, RCB 64                 aligned   99.9   99.8   99.9   98.7
MPS 256, RCB 64                 unaligned 75.4   77.6   77.0   75.3
MPS 512, RCB 64                 aligned   89.0   87.1   89.5   90.8
MPS 512, RCB 64                 unaligned 81.2   80.8   81.4   81.3
MPS 512, RCB 128                aligned   91.3   91.6   94.4   93.6
MPS 512, RCB 128                unaligned 81.6   82.1   83.6   84.1
=============================== ========= ====== ====== ====== ======

The bound that the architecture sets on the six ``ib_read_rate`` settings is
given in the following table. Each port reads 512-byte reads at 90 % of its
link beat slots (0.52 beats per cycle), and a completion's link beats include
its 3-DW header. Half of the reads of every port go to each master. An
aligned read carries 8 R beats and holds 8 lines, an unaligned read 9 beats
and 9 lines, so a master can hold at most 64 aligned or 56 unaligned reads
(512 lines). The allowed hold is the longest time a read may keep its slot
and lines at that read rate. Every setting asks less than the one R beat per
cycle of a master, and every allowed hold is well above the 437 cycles from
AR to the last R beat, so all six settings can reach 90 % with this
architecture. A port at MPS 512 then keeps about 19 reads on each master,
within its 32 slots and 256 lines.

============= ========= ================= ============= ============= =========
Settings      Reads     Link beats a read R beats a     Reads a cycle Allowed
                        (ports 0 to 3)    cycle of a    of a master   hold
                                          master                      (cycles)
============= ========= ================= ============= ============= =========
Mix 0         aligned   12, 10, 9, 9      0.84          0.106         607
Mix 1         aligned   10, 9, 12, 12     0.79          0.098         651
Mix 2         aligned   9, 12, 10, 10     0.82          0.103         624
Mix 0         unaligned 12.3, 10.3, 9, 9  0.94          0.104         537
Mix 1         unaligned 10.3, 9, 12.3,    0.87          0.097         580
                        12.3
Mix 2         unaligned 9, 12.3, 10.3,    0.91          0.101         556
                        10.3
============= ========= ================= ============= ============= =========

The mixes set MPS and RCB per port as follows: mix 0 is MPS 128, 256, 512,
512 with RCB 64, 128, 64, 128, mix 1 is MPS 256, 512, 128, 128 with RCB 128,
64, 128, 64, and mix 2 is MPS 512, 128, 256, 256 with RCB 64, 64, 64, 128.
The unaligned figures average the start offsets that the tests draw. A read
that is completed in one completion at MPS 512 takes 9 link beats whether it
is aligned or not, while smaller MPS values add a header beat for every
completion.

The measured hold exceeds the allowed hold in mixes 0 and 2 and comes within
30 cycles of it in mix 1, where port 1 at MPS 512 still misses the target,
because the shortage comes in bursts. The checker splits the hold
into the time from AR to the first and the last R beat and the time to the
return of the slot at the read of its last line. Counts over the 300 reads
of each port on seed 1 are given in the following table, per master, with
``rob_crowded`` the cycles in which three or four walkers of the master
asked for the reorder buffer read port.

============= ========= ======== ======== ========= ======== ======== ===========
Settings      Reads     R busy   AR to    AR to     Hold     Buffer   Crowded
                        (%)      first R  last R    (cycles) reads    cycles
                                 (cycles) (cycles)           (%)      (%)
============= ========= ======== ======== ========= ======== ======== ===========
Mix 0         aligned   72.8     430      437       643      73       32
Mix 1         aligned   72.7     426      434       623      73       24
Mix 2         aligned   72.8     429      436       633      73       32
Mix 0         unaligned 80.6     430      438       590      81       23
Mix 1         unaligned 79.7     428      436       575      80       16
Mix 2         unaligned 79.6     428      436       588      80       24
============= ========= ======== ======== ========= ======== ======== ===========

The rates of the six tests on seed 1 are given in the following table, in
percent of the link beat slots of each port.

============= ========= ====== ====== ====== ======
Settings      Reads     Port 0 Port 1 Port 2 Port 3
============= ========= ====== ====== ====== ======
Mix 0         aligned   100.0  83.4   75.2   74.9
Mix 1         aligned   90.6   83.4   100.0  100.0
Mix 2         aligned   82.3   100.0  84.4   84.2
Mix 0         unaligned 100.0  84.7   75.6   74.3
Mix 1         unaligned 93.7   84.4   100.0  100.0
Mix 2         unaligned 71.7   98.3   88.0   84.2
============= ========= ====== ====== ====== ======

About 140 to 210 cycles of every hold are spent after the last R beat, and
the ports that miss the target are rarely held by their links (``txc_stall``
at most 177 of about 6,500 busy cycles). Their formatters wait for lines
instead. The memory is not the cause, since the first R beat follows the AR
by 26 to 30 cycles more than the memory latency on average. The cause is the read port of the reorder buffer,
which gives one line per cycle to the four walkers of its master. Each port
reads eight 512-byte reads from one master before its addresses cross to the
other, and ports that share a slow master are slowed together while the
ports on the other master catch up and join them. For stretches of tens of
cycles all four walkers of one master then ask for lines. Each gets
one line in four cycles, while a completion stream at link rate needs 0.58
lines per cycle and the read port of the other master is idle. Data waits in
the buffer, slots and lines return late, and issue stops on an empty slot
pool (aligned) or line pool (unaligned). A port at MPS 512 asks for the most
reads per cycle, so the round-robin issue arbiter, which is fair per read,
leaves it furthest short of its rate.

Returning the slot at the last R beat does not help as long as lines are
reserved at issue and returned as their data leaves, because the line pool
holds exactly 64 aligned or 56 unaligned reads, so it runs dry at the same
hold time as the slot pool. Two changes were run on mixes 0 and 2, aligned and
unaligned, and neither was kept. A park limit of 32 lines for a port held by
its link brought every port to between 73 and 88 %. An eight-line walker
buffer moved the rates by up to 8 points either way, and no port below 90 %
reached it. Reaching the target needs a second read of the reorder buffer
per cycle on each master (a second bank or copy of the buffer and line
table, and two returns per cycle into the free list and the issue
counters). This has not been built or measured.

5 Outbound path
===============

5.1 trv_obreq
-------------

trv_obreq decodes s_axi requests and sends each outbound TLP to trv_ord on
the ``txr`` stream (one TLP at a time, ``txr_port`` and ``txr_np`` constant over
the TLP). It owns each port's completion pool (64 lines, linked free list
like the posted buffer), the tag tables and the timers. Released completions
arrive on ``rel``. Configuration accesses to ECAM bus 0 go to trv_regs on
``cfg_req`` (valid and ready), and ``cfg_rsp_data`` is valid, with
``cfg_rsp_valid``, exactly one cycle after the request is taken. Outbound
configuration requests use the 3-DW header, and a non-posted TLP on ``txr`` is
always one beat of at most four DW.

The submodules are listed in the following table.

================== ==============================================================
Module             Job
================== ==============================================================
trv_obreq_decode   Two-stage decode of AR and AW against ECAM and the windows,
                   followed in trv_obreq by a decoded request queue (2 entries)
trv_obreq_rdissue  Read admission, tag request, MRd and CfgRd headers, local
                   answers
trv_obreq_rdpark   Read side queue (4 decoded requests)
trv_obreq_wr       Write admission, posted B queue (32), CfgWr, local answers
trv_obreq_wrpark   Write side queue (4 entries, configuration writes with their
                   data or runs of held posted B responses)
trv_obreq_wscan    Strobe scan of posted bursts into TLP segments
trv_obreq_wemit    Write buffer (16 beats) and MWr emitter
trv_obreq_idord    Per-ID count and destination of owed responses, one per
                   channel
trv_obreq_tags     Per-port tag table, timers, read and configuration write
                   answer order
trv_obreq_pool     Per-port completion pool and line lists
trv_obreq_rresp    R channel, flush answers first
trv_obreq_bresp    B channel, flush answers first
================== ==============================================================

Each decoder is followed by a queue of decoded requests, which the issue
stage reads ahead of the decoder output when it is not empty. The second
decode stage never waits, because a request that the issue stage does not
take moves into the queue. The requests held by the two decode stages and
the queue together are limited to two, so the address channel is held
exactly as if the decoder stalled, and the queue always has room. While
``commit_pending`` is high the decoders take nothing new, and ``quiesce_ob``
rises at most two cycles after ``commit_pending`` even when a read waits
for a tag or for a completion that trv_tlrx holds back during the commit.
The queue is bypassed when empty, so it adds no cycle to the MMIO latency.

Each channel keeps, for each of the 256 AXI IDs, a count of responses owed
and their destination. A read port, the local answer queue
and, on the write channel, the posted B queue each answer in request order,
so responses of one ID stay in order as long as all that are owed come from
one destination. A decoded request that would break this is pushed
into its side queue instead of being admitted. The side queue offers its
oldest entry that is the oldest of its ID and whose destination matches,
and that entry is admitted ahead of the decoder. A root port header read
shown to trv_regs keeps the decoder's turn until it is taken.

A held posted write is admitted into the emitter like any other, but its
entry in the posted B queue is marked. When the marked entry reaches the
head with its burst finished, it moves one count to the oldest run of its
ID in the write side queue instead of answering. A run answers on B once
nothing older of its ID is owed, and its B beats are not counted for the
ID. Bursts finish in write order (``posted_done``, at most one per
cycle), which lets one counter serve the whole posted B queue.

The tag table marks a read whose completion is poisoned or has lost pool
data and answers it with the error response when its last completion is
released. A completion status other than SC ends the read at once.

5.2 Transmit queues and trv_fc
------------------------------

Each port's transmit side is one trv_ord_tx, which contains the class queues
(trv_ord_tx_queue) and the scheduler, beat reader and output FIFO. The
posted and completion queues keep their beats in rings (64 and 32 lines)
with a descriptor FIFO beside each, and the non-posted queue keeps the four
DW of each request in flops. Posted writers (trv_obreq and the peer
ports) take the posted ring one TLP at a time. A class is eligible when its
head TLP is fully buffered and trv_fc raises ``tx_ok`` for it. trv_ord shows
the head of each class on ``tx_head_valid`` (bit 0 posted, bit 1 non-posted,
bit 2 completion) and its data credits on ``tx_need_*``, and consumes
credits with ``tx_consume_valid`` in the cycle a TLP is started (one header
credit and ``tx_consume_data`` data credits of ``tx_consume_class``).

The shared ``txr`` stream enters each port through a one-entry skid buffer.
``txr_ready`` is the empty flag of the addressed port's buffer, a flip-flop,
so it does not wait on the posted writer arbitration. A beat that the class
queues refuse is held in the buffer and offered again before the port takes
another one, and a beat for a port whose buffer is empty goes straight to
its queues. A refused beat waits in the buffer instead of on the stream,
so beats for the other ports can pass it.

A started TLP is read one beat per cycle into a three-entry output FIFO that
feeds ``m_tx``. The room check counts the beat in the read stage but not the
one leaving on ``m_tx`` in the same cycle, which keeps ``m_tx_ready`` off the
read path, and three entries are the fewest that still stream one beat per
cycle under it. ``tx_stop`` acts on the output stage in the cycle it rises.
From then on only a nullified eop beat is presented, and only while a TLP is
in progress, and every other beat left in the output FIFO is dropped. The
ring lines of a cut TLP are returned at once. ``flush`` or a low ``running``
also drops each class head as it appears and takes every TLP offered to the
port without storing it.

trv_fc keeps, per class, a register of the data room left under the link
partner's limit after the credits consumed up to the present cycle, and a
register of the header check, so ``tx_ok`` depends on ``tx_need_*`` through
one subtraction and a compare. A raised limit is therefore used from the
cycle after it arrives. A class whose limit falls, or that stops being
infinite, is held for one cycle, and so is every class in the first cycle of
``link_up``. With steady limits ``tx_ok`` follows the credit rule of the
Torrevieja-RC Interface Specification, section 4.2, in every cycle, which
the bound assertion ``a_gate_exact`` checks.

trv_fc returns receive credits on the ``rxfc_*_inc`` outputs. In the first
cycle after ``link_up`` rises it emits the full advertisement (32 PH, 272 PD,
32 NPH, 64 NPD) as one increment, and after that every credit freed inside
the block.

trv_fc counts, per class, the consecutive cycles in which the class head is
valid and held, because ``tx_ok`` is low or because the link controller is
not taking the beat presented on ``m_tx`` (``m_tx_valid`` high and
``m_tx_ready`` low). A cycle in which the head is not held starts the count
again, so a link that still takes beats, however slowly, does not trip the
trigger through its ready. The timer expires (cycle 0 of the trigger) in the
cycle in which a head has been held for STALL_TIMEOUT + 1 consecutive
cycles, and ``trig_txstall`` pulses in the next cycle, once per wait. A
STALL_TIMEOUT of 0 disables it.

5.3 Size of trv_ord
-------------------

Most of trv_ord is the per-port epoch counters (128 counters of 9 bits, each
with four update terms), the flip-flop queues of trv_ord_rx and the 512-bit
datapath of the transmit side. The cells of trv_ord are given in the
following table, summed over the four copies of each submodule, for the RTL
of main commit 30a57e4 and for this RTL. They were counted by ``make area``,
which runs the Yosys generic synthesis with the hierarchy kept and no
technology mapping, so a cell is a generic gate or flip-flop and each
register file macro counts as one cell. The counts rank the submodules but
are not ASAP7 cells, which ``make synth`` reports (Torrevieja-RC Synthesis,
section 4). The RTL changes behind the figures are the shared release
search of trv_ord_rx (section 4.3), the four-DW non-posted store, the
three-entry output FIFO and the request skid buffers (section 5.2).

================================  ========  ========  ========  ==========  ==========
Submodule                         Copies    Cells     Cells     Flip-flops  Flip-flops
                                            30a57e4   now       30a57e4     now
================================  ========  ========  ========  ==========  ==========
trv_ord_rx, own logic             4         81766     75994     19484       19484
trv_ord_epoch                     4         42688     42644     4792        4792
trv_ord_peer with its FIFO        4         25711     25799     6940        6940
trv_ord_tx, own logic             4         10156     12792     1148        2716
Transmit output FIFO              4         14652     10472     8324        6248
trv_ord_tx_queue, own logic       4         10960     10964     324         324
Non-posted FIFO                   4         16696     9016      8820        4724
Posted descriptor FIFO            4         11336     11322     3684        3684
Completion descriptor FIFO        4         9480      9480      3028        3028
Arbiters, RAM wrappers, top       1 to 4    1967      1967      53          53
Total                                       225412    210450    56597       51993
================================  ========  ========  ========  ==========  ==========

The small changes in the epoch counters, the peer copy and the posted
descriptor FIFO come from the mapping alone, because their RTL did not
change. The skid buffers add 2,080
flip-flops to trv_ord_tx, and the narrower non-posted store (with its
staging register) and the shorter output FIFO remove 6,684.

6 Containment
=============

Each trv_ctn drives the control outputs given in the following table. Every
output except ``tx_stop`` comes from a flop, and ``link_disable`` is also
forced high while ``rst_n`` is low.

============= ==============================================================
Output        Meaning
============= ==============================================================
running       State is RUNNING
tx_stop       Stop starting TLPs and nullify a TLP in progress
rx_discard    Discard receive beats
flush         State is CONTAINING: answer or drop everything owed
link_disable  Hold the link down
state         CONTAINED, RUNNING or CONTAINING
cause         Trigger that started the last containment (sticky)
trig_seen     Every trigger seen this cycle, enabled or not
contain_event One-cycle pulse on entry to CONTAINING
============= ==============================================================

``tx_stop`` is the OR of its register and an enabled ERR_FATAL,
ERR_NONFATAL, malformed or transmit stall trigger while the port is
RUNNING. These four triggers leave flops, so the transmit stream stops in
the cycle they arrive while the state register follows one cycle later. The
completion timeout comes from the tag search in trv_obreq and link-down from
the ``link_up`` pin, so both take the registered path to keep deep logic and
an input pin off the transmit outputs. trv_tlrx raises its triggers from the
first cycle in which the eop beat sits in its line stage, so a tail line or
a stall never delays them. The resulting cycles, counted from cycle 0 as
the Torrevieja-RC Interface Specification defines it in section 11, are
given in the following table.

===================================== ============== ============ ===============
Trigger                               At trv_ctn     Transmit     Receive
                                                     stopped      discarded
===================================== ============== ============ ===============
ERR_FATAL, ERR_NONFATAL, malformed    2              2            3
Completion timeout                    0              1            1
Transmit stall                        1              1            2
Surprise link-down                    0              1            1
===================================== ============== ============ ===============

``trv_ctn_stop_chk`` checks the specification's bound at the pins for every
trigger. ``owed_idle`` is the AND of the ``idle`` outputs of trv_tlrx,
trv_ord, trv_dmar and trv_obreq for the port. Each is high when that unit
owes the port nothing and holds none of its buffer lines.
