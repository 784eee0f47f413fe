==========================================
Torrevieja-RC Ordering Engine
==========================================

trv_ord orders the inbound TLPs of each root port with epoch counters. The
rules below were model-checked in Murphi before the RTL was written, and the
RTL builds its epoch logic from sections 2 to 5.

1 Terms
=======

The following terms are used throughout.

=====================  =========================================================
Term                   Meaning
=====================  =========================================================
Write                  A posted memory write that trv_ord issues: an MWr to
                       memory (master 0 or 1 by address bit 12), an MWr in the
                       port's MSI window (a barrier write), or a peer write.
Destination            Master 0, master 1 or peer. Each port has one posted
                       issue queue per destination.
Complete               A memory write is complete when its B is received; a
                       peer write when the peer transmit queue accepts it (or
                       drops it because the target port is not running).
Stream                 Requester ID bits [1:0] of the TLP (Completer ID bits
                       [1:0] for a completion). Four streams per port.
Barrier                A TLP that may not be released until earlier writes of
                       its port (of its stream, with IDO) are complete.
Epoch                  A group of writes enqueued between two epoch closes.
Sequence number        An epoch's number modulo 256; its slot in the ring is
                       the low 5 bits.
=====================  =========================================================

2 Ordering rules as built
=========================

2.1 Queues
----------

Each port has the inbound queues listed in the following table. Every queue
is a FIFO: an entry is released, issued and taken in enqueue order within its
queue, and a released entry may leave before earlier entries of other queues.

==================  ==========================  ====================================
Queue               Holds                       Taken by
==================  ==========================  ====================================
P0, P1              writes and MSI-window       trv_dmaw, master 0 / master 1
                    writes for that master
PP                  peer writes (all targets)   peer copy to the target's transmit
                                                queue, accepted in order
NP                  reads (MRd), unsupported    trv_dmar (a malformed TLP leaves
                    and malformed non-posted    by itself and only returns its
                    requests                    credits)
CPL                 completion descriptors      trv_obreq (answers s_axi)
INTX                Assert/Deassert_INTx        INTx level of the port
==================  ==========================  ====================================

Every queue but INTX has room for every TLP that the link can deliver to it,
so queue space holds the enqueue stage only when the INTX queue is full, and
the only other hold is the full-ring hold of section 3.4. The depths are
given in the following table.

==================  =====  ===============================================
Queue               Depth  Bound
==================  =====  ===============================================
P0, P1, PP          32     one shared slot per posted header credit (PH)
NP                  32     one entry per non-posted header credit (NPH)
CPL                 128    96 completions, derived below
INTX                4      none
==================  =====  ===============================================

Completion credits are infinite, so the CPL bound comes from the requests of
the port instead. A port has 32 tags. A read of up to 512 bytes reserves one
line of the port's completion pool for each 64-byte block it spans when it
is issued (at most nine), and the pool has 64 lines. The tag and its lines
stay reserved until the last of its completions that trv_ord has taken is
released. A completer splits a read only at a read completion boundary, a
multiple of 64 bytes at either RCB (PORT_CTRL.RCB), so every completion with
data of one read starts in a 64-byte block of its own, and a port can have
at most 64 completions with data queued. A completion without data ends its
request (a configuration write, or a status other than SC), which allows one
more per tag. The queue therefore holds at most 64 + 32 = 96 completions and
is built with 128 entries. The tags alone would allow 32 x 9 = 288, nine
completions of 64 bytes or less for each unaligned 512-byte read.

A completer that splits more finely than its RCB can fill the CPL queue.
The queue then holds the receive stream until its completions are released,
and no TLP is lost.

2.2 Barrier table
-----------------

The waits of each later TLP are given in the following table. Only the later
TLP's attributes relax the order; every earlier write counts, whatever its own
RO bit. The row "write without RO" is the adopted rule (section 9.1 shows the
counterexample against the original rule).

==============================  =========  ====================================
Later TLP                       Barrier    Waits for
==============================  =========  ====================================
Read (RO ignored)               yes        every earlier write of the port
Completion without RO           yes        every earlier write of the port
Completion with RO              no         nothing
MSI-window write without RO     yes        every earlier write of the port
MSI-window write with RO        no         nothing
INTx message (RO ignored)       yes        every earlier write of the port
Write without RO, while some    yes        every earlier write of the port
other destination has an
unfinished write (dcnt != 0)
and unc[dest] is set
Write without RO, while every   no         nothing: earlier writes to its own
other destination has                      destination are ahead of it in the
dcnt = 0, or unc[dest] is                  same queue (same AWID, or the
clear                                      in-order peer queue), and with
                                           unc clear so is a barrier write
                                           that waits for every other write
Write with RO                   no         nothing
Any barrier above with IDO      yes        only earlier writes of its own
                                           stream
==============================  =========  ====================================

``dcnt[d]`` counts the port's writes to destination ``d`` from enqueue to
completion, MSI-window writes included (section 4.2). The test uses all
streams, also for an IDO write; an IDO write found to be a barrier then waits
only for its own stream.

``unc[d]`` is set by the enqueue of a write to any destination other than
``d`` and cleared by the enqueue of a barrier write to ``d`` whose stream mask
is all ones. While it is clear, every earlier write to another destination
is older than a barrier write ahead in the queue of ``d``, and that barrier is
released only after those writes are complete. A run of writes to one master
then pays the B latency once, at its first write, instead of once per write.
A B never clears ``unc``, so a stale bit only adds a wait.

In relaxed mode (per port, off by default) a write without RO is never a
barrier; ordering across the two masters is then the interconnect's, and the
models do not cover it.

2.3 What a release means
------------------------

The release of each kind of TLP is defined in the following table. The
ordering guarantee holds at this point.

==================  ============================================================
TLP                 Released means
==================  ============================================================
Write               may be issued when it reaches the head of its P queue
Read                may be taken by trv_dmar (AR issue)
Completion          the answer (or last completion of a split read) goes to
                    trv_obreq; a completion marked dead by a timeout or the
                    containment flush frees its lines without an answer
INTx                the INTx level changes
==================  ============================================================

3 Epochs
========

3.1 Per-port state
------------------

The ring has ``E = 1 << TRV_EPOCH_W`` slots. The product is built with
``E = 32``, and the formal proofs with ``E = 4``. Each port keeps the
registers listed in the following table (given for 32 epochs and 4
streams). All of them are flops, read and written in one cycle.

===================  ===================  ======================================
Register             Width                Content
===================  ===================  ======================================
``cur``              8                    sequence number of the open epoch
``old``              8                    sequence number of the oldest epoch
                                          not yet retired
``cnt[32][4]``       9 each (1152 bits)   writes in flight per epoch slot and
                                          stream, at most 384: 128 issued on
                                          each master plus at most 128 queued
                                          or peer writes (one buffer line each)
``dcnt[3]``          9 each               unfinished writes per destination
                                          (master 0, master 1, peer)
``unc[3]``           1 each               a write to another destination was
                                          enqueued after the last all-stream
                                          barrier write to this one
``nz[32][4]``        derived              ``cnt != 0``, combinational
===================  ===================  ======================================

Each queue entry carries the fields in the following table.

================  =====  ======================================================
Field             Bits   Content
================  =====  ======================================================
``bar``           1      the entry is a barrier
``bseq``          8      barrier: the epoch boundary; it waits for epochs
                         ``[old, bseq)``
``smask``         4      barrier: streams it waits on (one-hot with IDO, all
                         ones otherwise)
``ep``            5      write: slot of the epoch it is counted in
``strm``          2      write: its stream
``rel``           1      released (set by the release check, section 5.3)
================  =====  ======================================================

Each port also has one tag FIFO per master (128 entries of ``{ep, strm}``,
7 bits), written when the write's AW is issued and read when its B returns.
B responses of one AWID return in issue order, so the FIFO head is always the
write a B belongs to. The peer queue needs no FIFO: acceptance is in queue
order and the accepted entry carries ``ep`` and ``strm``. A B for a port whose
tag FIFO is empty is an error (logged, ignored).

3.2 Enqueue
-----------

At enqueue of TLP ``X`` (registered values only):

* ``bar = barrier(X)`` by the table of section 2.2, using ``dcnt`` and
  ``unc``.
* ``close = bar & |nz[cur[4:0]][*]`` (the open epoch has a write in flight,
  of any stream).
* ``full = ((cur - old) mod 256 == E - 1)``.
* ``hold = close & full``: ``X`` stays at the enqueue stage, and so does every
  TLP behind it.
* Otherwise ``X`` enters its queue with ``bseq = close ? cur + 1 : cur``;
  ``cur`` becomes ``cur + close``; a write gets ``ep = bseq[4:0]`` and
  increments ``cnt[ep][strm]`` and ``dcnt[dest]``, and sets ``unc`` of the
  other destinations. A write with ``bar`` and all streams in ``smask``
  clears ``unc[dest]``.

A barrier therefore waits only for epochs before its own boundary and never
for a write enqueued after it: a barrier write is counted in the epoch it
opened, the next write joins that epoch, and only a later barrier waits for
both (finding 2).

3.3 Release condition
---------------------

For a barrier entry with boundary ``b`` and stream mask ``M``, with
``d = (b - old) mod 256``::

    released = !bar
             | d == 0                              (all earlier epochs retired)
             | d >= E                              (old has passed b)
             | AND over k in [0, d) of ((nz[(old + k) mod E] & M) == 0)

In hardware the last term is an E-bit window mask, slots ``old mod E`` up
to ``(b - 1) mod E`` with wrap, ANDed with ``|(nz[e] & M)`` per slot and
OR-reduced. A non-IDO barrier needs only ``d == 0``, one cycle after the last
epoch before it retires; the window term gives the release in the cycle after
the last decrement and is what IDO needs.

3.4 Retire and full ring
------------------------

``old`` advances by one when ``old != cur`` and ``nz[old[4:0]][*]`` is all
zero: at most one epoch retires per cycle. A full ring (E - 1 closed epochs
plus the open one) holds only a TLP that must close; it enters in the cycle after
the oldest epoch retires, at most one B latency later. Writes, RO TLPs and
barriers that find the open epoch empty enter a full ring without waiting.

4 Counters
==========

4.1 Epoch counts
----------------

Per cycle one counter may receive one increment (enqueue) and up to three
decrements (master 0 B, master 1 B, peer acceptance of this port). The
update is one adder per counter::

    cnt'[e][s] = cnt[e][s] + inc(e,s) - dec0(e,s) - dec1(e,s) - decp(e,s)

An increment and a decrement on one counter in one cycle cancel. The
pipeline model has this case and checks every count against the writes in
flight after every cycle.

4.2 Destination counts
----------------------

``dcnt[d]`` is incremented at the enqueue of a write or MSI-window write to
``d`` and decremented at its completion (B, or peer acceptance). Master 0
and master 1 each deliver at most one B per cycle and the peer path one
acceptance, so each ``dcnt`` sees at most +1 and -1 per cycle.

5 Cycle behaviour
=================

5.1 One cycle
-------------

Everything below reads the registers at the start of cycle ``t`` and writes
them at the clock edge. The work of one cycle is listed in the following
table.

=================  =====================================  =====================
Step               Reads (cycle t)                        Writes (edge)
=================  =====================================  =====================
Enqueue            ``cur``, ``old``, ``nz[cur]``,         ``cur``, queue entry,
                   ``dcnt``, ``unc``, TLP header          ``cnt`` inc, ``dcnt``
                                                          inc, ``unc``
Release (one per   ``old``, ``nz``, the entry at the      entry ``rel``
queue)             queue's release pointer
Issue (per P       head entry with ``rel``                AW, tag FIFO push
queue)
Completion         tag FIFO heads, B/acceptance valid     ``cnt`` dec, ``dcnt``
                                                          dec, FIFO pop
Retire             ``old``, ``cur``, ``nz[old]``          ``old``
=================  =====================================  =====================

5.2 Same-cycle cases (no bypasses)
----------------------------------

The same-cycle cases and their outcome are given in the following table.
Apart from the summed counter update of section 4.1 there is no bypass; every
case below is safe because a stale value is a larger count, so it delays and
never releases early.

=============================================  ================================
Case                                           Behaviour
=============================================  ================================
Decrement and increment on one counter         summed (section 4.1)
Release check in the cycle of the last         sees the old count; releases
decrement of its window                        the next cycle
Retire in the cycle of the last decrement      retires the next cycle
Enqueue in the cycle of a decrement to the     closes an epoch that becomes
open epoch                                     empty; it retires a cycle later
Enqueue in the cycle a ``dcnt`` reaches zero   the write is made a barrier
                                               (one needless wait)
Held TLP in the cycle ``old`` advances         enters the next cycle
Back-to-back enqueues                          the second sees the first's
                                               increment (single-cycle
                                               read-modify-write; if the RTL
                                               pipelines the counter update,
                                               it must bypass it)
=============================================  ================================

5.3 Release pointer
-------------------

Each queue has a release pointer besides its head: the oldest entry not yet
released. The release condition is evaluated for that entry in every cycle,
whether or not the head can leave, and sets its ``rel`` bit. This keeps a
barrier stuck behind a released but blocked head (a read waiting for a
trv_dmar slot) from seeing ``old`` run far past its boundary. ``old`` moves
by at most one per cycle and the pointer by one entry per cycle, so a
pointer entry can lag ``old`` by at most its queue depth (at most 128); the
8-bit sequence number tells "passed" (``d >= 32``) from "waiting" for any lag
up to 224. With only 5-bit epoch numbers a passed barrier would wait for live
epochs.

6 Models
========

The models are ``dv/murphi/trv_ord_msg.m`` (message level) and
``dv/murphi/trv_ord_pipe.m`` (cycle level). ``make model`` runs them
(``dv/murphi/model.mk``; it needs the Debian package rumur and installs
nothing). The following table gives their configuration and the results of
the last run on an 8-core machine.

==================  ===========================  =============================
Item                trv_ord_msg.m                trv_ord_pipe.m
==================  ===========================  =============================
Ports               1                            1
Epoch slots         2 (absolute numbers)         2 slots, sequence mod 8
Streams             2                            2
Destinations        master 0, master 1, peer     master 0, master 1, peer
TLPs                3 from reset, or 2           3 from reset, or 2
                    preloaded writes + 2         preloaded writes + 1
                    (full ring)                  (full ring)
Read engine         free or stalled for ever     free
Deadlock check      no stuck state               liveness: every TLP finishes
States              2,259,376                    3,012,582
Run time            128 s                        180 s
Result              no error                     no error
==================  ===========================  =============================

Run times are wall-clock on an 8-core machine that was also running other
builds and simulations (load average about 20), with the models run one after
the other; ``make model`` took 5 min 34 s including the two rumur and gcc
compiles. Rumur's verifier uses every core, so a 2-core machine takes
longer, and the pipeline model is the one closest to the five-minute limit
that ``model.mk`` enforces per model (``MODEL_TIMEOUT``).

6.1 Message model
-----------------

One port receives a nondeterministic sequence of writes (three destinations),
MSI-window writes, INTx messages, reads and completions, each with RO, IDO
and a stream chosen freely wherever they change anything. The memory makes
same-AWID writes visible in issue order and sends B in issue order per AWID
and in any order across masters; the peer accepts in order. B and
acceptance are messages that trv_ord matches against its tag FIFO head, and a
message that trv_ord does not expect (empty FIFO, wrong write) is an error.
The containment flush may answer a queued completion at any time. Two
starting points are explored: reset, and a full ring (a write to master 0
in epoch 0, then a write without RO to master 1 that closed it). The read
engine either takes released reads or is stalled for ever.

6.2 Pipeline model
------------------

One port, the tables of section 3.1 at 2 slots, 8 sequence values and 2
streams, one rule per clock cycle with all updates at the edge, the summed
counter update as the only bypass, one release check per queue per cycle at
its release pointer, one retire per cycle. The inputs of each cycle are
chosen freely: a TLP at the enqueue stage, visibility on each master, a B on
each master, a peer acceptance. Ghost absolute epoch numbers check the
modular release decision against the exact one in every cycle.

7 What the models check
=======================

The properties checked are listed in the following table.

===========================================  ==================================
Property                                     Where
===========================================  ==================================
No read, completion, INTx or barrier write   both: assertion at release
is released before every earlier write it
waits for is visible
No write becomes visible before an earlier   both: assertion at visibility
write that it may not pass (no RO; same
stream with IDO)
Posted traffic and completions finish while  msg: runs with the read engine
the read engine takes nothing                stalled for ever
No deadlock, including the full ring and     msg: no stuck state except
finding 2's sequence                         quiescence; pipe: liveness (every
                                             state can finish)
Every write completes exactly once           both: B/acceptance matched to the
                                             tag FIFO, counts never underflow,
                                             counts equal the writes in flight
Every completion answered exactly once,      msg: answered bit, flush marks the
flush included (finding 5)                   completion dead
Ring occupancy below the ring size           both: invariant
Modular release decision is exact            pipe: assertion every cycle
===========================================  ==================================

Cover points confirm that the runs reach the full-ring hold (any TLP, and an
MSI-window write), a write joining the epoch of a waiting barrier write
(finding 2), a completion flushed while it waits (finding 5, message model),
an IDO barrier released past another stream's earlier write (pipeline
model), and a write without RO that enters behind a waiting barrier write to
its own destination and is no barrier itself (both models). ``make model``
prints their hit counts.

8 What the models leave out
===========================

The following are outside the models.

* Four streams, 32 slots and 128 writes: the models use 2 streams, 2 slots
  and 3 to 4 TLPs; the rules do not depend on the sizes except through the
  full-ring hold, which 2 slots reach.
* Two ports: a second port shares only the masters, and its writes carry a
  different AWID, so it adds no order; not run.
* INTx level values, split completions, error responses, buffer lines and
  credits, the W data path, containment other than the completion flush,
  relaxed mode, commit of new windows.
* The release pointer lag bound of section 5.3 at full queue depth: the
  pipeline model checks the modular decision only for its own small queues.
* Longer sequences: the message model offers at most 3 TLPs from reset or 2
  after the full-ring start, the pipeline model 3 or 1. Four TLPs from reset
  ran past five minutes in both (the message model passed 49 million states
  without finishing). The full-ring start is how the hold and finding 2's
  sequence (write, barrier, MSI held, write) are reached within that limit.
* The read engine stalled for ever is explored only in the message model.
* AW back-pressure is not a separate input; a late AW is the same to the
  epochs as a late visibility.

9 Counterexamples and decisions
===============================

9.1 Counterexamples
-------------------

Each counterexample becomes a directed test, named in the following table
(the testbench team writes them).

=============================  ===================================  ================
Test                           Stimulus (one port, default mode)    Expected
=============================  ===================================  ================
``ord_cex_dest_return``        W1 MWr to master 0, no RO (its RO    W3 is not
                               bit changes nothing); W2 MWr with    visible before
                               RO to master 1; W3 MWr (completion   W1: W3 waits
                               queue entry) without RO to master    for W1's B
                               1; master 0 B slow (>= 300 cycles),
                               master 1 fast
``ord_cex_dest_return_ido``    W1 MWr to master 0, RID stream 0;    W3 not visible
                               W2 MWr to master 1, RID stream 1,    before W1; W2
                               IDO; W3 MWr to master 1, RID stream  may be
                               0, IDO, no RO; master 0 B slow
``ord_cex_dest_return_msi``    MSI-window write to master 0 (no     W3 not visible
                               RO); MSI-window write to master 1    before the
                               with RO and IDO; MWr to master 1     first MSI
                               without RO; master 0 B slow
=============================  ===================================  ================

All three are failures of the original architecture rule "a write without RO to the same
destination as the port's previous write waits for nothing": the previous
write went to the same master but itself did not wait, so the later write
passes a write to the other master. The first two are the second design review's
cases, checked with ``SCENARIO : 1`` and ``SCENARIO : 2``; the third is the
shortest trace the free-stimulus message model found (the pipeline model
finds the same shape with the masters exchanged and the second MSI carrying
IDO of another stream). The adopted rule (section 2.2) passes all of them.

To reproduce, run ``make model-cex`` (or ``make -f dv/murphi/model.mk
model-cex``). It copies each model to the build folder
with ``PLAN_RULE : true`` (and ``SCENARIO : 1`` or ``2`` for the directed
sequences), runs it, prints the failed assertion "barrier or ordered write
overtook an earlier write", leaves the rule-by-rule trace in
``$(BUILD)/murphi/<name>.log``, and fails if a model finds no error. The
free-stimulus traces may differ from run to run because the verifier runs on
several threads; all of them show this shape.

The models found no other counterexample against the rules and pipeline of
sections 2 to 5. The following tests cover the cases that the models reach
and that the design reviews named, so that the RTL is held to the same
behaviour.

==============================  ===============================================
Test                            Stimulus and check
==============================  ===============================================
``ord_full_ring_msi``           writes alternating with reads until 31 epochs
                                are closed, then an MSI-window write and data
                                writes behind it (finding 2): the MSI enters
                                in the cycle after the oldest epoch retires,
                                the later writes are not waited for by it, no
                                hold lasts longer than one B latency
``ord_same_cycle_inc_dec``      a write enqueued into the open epoch in the
                                cycle a B for the same epoch and stream
                                returns: the count ends unchanged, the next
                                barrier waits for the new write only
``ord_release_last_dec``        a read whose only earlier write gets its B:
                                released exactly one cycle after the B
``ord_np_stall_posted``         trv_dmar takes no read for 1000 cycles while
                                writes, MSI, INTx and completions flow
``ord_flush_queued_cpl``        a completion waiting behind a slow write is
                                flushed by containment: one answer, none at
                                release (finding 5)
==============================  ===============================================

9.2 Decisions
-------------

The points in the following table were left open by the architecture and
were settled as shown.

===  ===========================================================================
No   Decision
===  ===========================================================================
1    A write without RO is a barrier when any other destination of its port
     has an unfinished write (``dcnt``), whatever the streams, unless an
     all-stream barrier write to its own destination has been enqueued
     since the last write to another destination (``unc``); the original
     "previous write" rule is wrong (section 9.1).
2    A barrier closes the open epoch when it holds a write of any stream, also
     for an IDO barrier (one OR per slot instead of a per-stream test; costs
     an epoch slot now and then).
3    A barrier write is counted in the epoch it opens; later writes join that
     epoch; only later barriers wait for it. No epoch is opened for a write
     that is not a barrier.
4    The full-ring hold applies only to a TLP that must close an epoch; the
     TLPs behind it wait because enqueue is in order. "Full" is 31 closed
     epochs plus the open one.
5    Reads and INTx ignore RO; INTx honours IDO. INTx has its own FIFO so that
     a blocked read or completion never holds it; later writes may pass an
     INTx, which is harmless because it carries no data.
6    Peer writes to all targets share one in-order peer queue; acceptance
     (or the drop by a target that is not running, finding 7) completes them.
7    Epoch numbers are 8-bit sequence numbers with a per-queue release pointer
     evaluated every cycle (section 5.3). This is from analysis: at the
     models' size a 2-value sequence number gave no error either.
8    No bypass from a decrement into the release, retire or enqueue decisions
     of the same cycle; the only same-cycle combination is the summed counter
     update. The cost is one cycle of release latency after the last B.
9    Queues never fill at enqueue (credits, tags and reserved pool lines bound
     them), so the only enqueue hold is the full ring, and a read never holds
     a write.
10   B of one port and master is matched to the head of a 128-entry tag FIFO
     of ``{ep, strm}``; an unexpected B is logged and ignored.
11   A completion marked dead by a timeout or the flush still passes through
     its queue in order and frees its lines at release, without an answer.
===  ===========================================================================
