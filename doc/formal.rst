================================
Torrevieja-RC Formal Proofs
================================

1 Design of the proofs
======================

The proofs run SymbiYosys on reduced instances of the units whose correctness
rests on ordering, ownership and atomic update: the inbound ordering engine
(trv_ord), the tag table of the outbound request unit (trv_obreq_tags), and
the register block (trv_regs) together with the decoders that route by its
active sets (trv_obreq_decode and trv_tlrx_decode). Each proof has a harness
in ``dv/formal`` that instantiates the shipped RTL, drives its inputs from a
free environment restricted by assumptions, keeps auxiliary registers (a
shadow of the writes in flight, of one watched tag or of the commit count)
and checks immediate assertions. Cover statements in each harness show that
the limits of the reduced instance are reached within the depth of its
proofs.

Every proved property is also written as concurrent SVA in a bound checker
(``dv/checkers/*_fv_chk.sv``), which the top-level Verilator build picks up
with the other checkers. The checkers keep their own shadow, sized for the
full block, so the same rules are checked in every simulation run.

The reduced sizes are given in the following table. The widths are set with
defines on the SymbiYosys command line. The product is built with the values
of the second column.

================================  =======  ======  ===============================
Item                              Product  Proofs  Set by
================================  =======  ======  ===============================
Root ports                        4        2       ``NUM_PORTS = 2``
Tags per port                     32       4       ``TRV_TAG_IDX_W = 2``
Epochs per port                   32       4       ``TRV_EPOCH_W = 2``
Writes outstanding per master     128      4       environment of ``trv_ord_fv``
Completions queued in trv_ord     32       4       environment of ``trv_obreq_fv``
for one port (tag proof)
================================  =======  ======  ===============================

2 Results
=========

The proofs and their results from ``make formal`` are given in the following
table. A bounded proof checks every run from reset up to its depth, counted
in clock cycles with the reset cycle as step 0. An induction holds for every
length of run. The run times are wall-clock with ten proofs sharing eight
cores on a machine loaded by other work, model preparation included, and the
engine times are the solver's own.

=================  ========  ============  ===========  ========  ======  ======
Proof              Property  Engine        Depth        Run time  Engine  Result
                                                                  time
=================  ========  ============  ===========  ========  ======  ======
``order_cpl``      O1-O3     abc bmc3      10           279 s     206 s   pass
``order_write``    O1-O3     abc bmc3      10           147 s     74 s    pass
``order_read``     O1-O3     abc bmc3      10           140 s     68 s    pass
``counts``         C1        abc bmc3      7            133 s     62 s    pass
``progress``       P1        abc bmc3      12           121 s     51 s    pass
``tags``           T1-T4     abc bmc3      12           41 s      12 s    pass
``commit``         R1-R5     smtbmc yices  induction 4  17 s      5 s     pass
=================  ========  ============  ===========  ========  ======  ======

The whole set took 4 min 40 s of wall-clock time and 8 min 48 s of
processor time. The three cover runs (``cover`` of each harness, to depth
10) took 90 s, 7 s and 10 s and reached every cover. The longest proof,
``order_cpl``, needed 206 s of engine time. In an earlier run on the same
machine under heavier load it came within 15 s of its 600 s limit.

The cover statements and the step at which each is first reached are given in
the following table. Each bounded depth is at least the step of the deepest
cover that its proof must contain plus the bound of its property. The order
proofs at depth 10 contain the full epoch ring (step 6) and four writes
outstanding on a master (step 9). The progress proof at depth 12 contains
the full ring and a wait of N = 6 cycles after it. The tag proof at depth 12
contains every tag allocated at once (step 6) and a timeout answer (step 8),
and T4 has a bound of one cycle. The count proof at depth 7 contains the
full ring but not four writes outstanding.

============================================================  ============  ====
Cover                                                         Harness       Step
============================================================  ============  ====
The watched barrier offered after its writes complete         trv_ord_fv    3
A write let go with writes to other destinations incomplete   trv_ord_fv    5
Full epoch ring holding an enqueue                            trv_ord_fv    6
Four writes outstanding on a master                           trv_ord_fv    9
Flush while a completion of the watched tag is queued         trv_obreq_fv  4
Retirement of that tag after its dead completion              trv_obreq_fv  5
Every tag of the port allocated at once                       trv_obreq_fv  6
A timeout answer for the watched tag                          trv_obreq_fv  8
A commit while a read request waits at the decoder            trv_regs_fv   3
A commit inside a received TLP                                trv_regs_fv   3
A read decoded under the sets of a later commit               trv_regs_fv   6
============================================================  ============  ====

3 Tag answers (trv_obreq)
=========================

3.1 Instance and environment
----------------------------

The proof is run on trv_obreq_tags with 4 tags, so the tag field carries a
6-bit generation. Each port has its own tag table and shares no tag state
with the others, so one table stands for every port. The configuration
(timeout period, error mode), the flush, allocation requests and their
fields, and the fields of each released completion (status, poison, length,
byte count, lower address, data) are free in every cycle.

The environment is restricted by the rules in the following table.

=================================  ===========================================
Input                              Rule
=================================  ===========================================
``rst_n``                          Low in the first cycle, high afterwards.
``cpl_end_ok``                     Only for a pending tag of the current
                                   generation, with the tag bits above the
                                   generation zero, as trv_tlrx checks it.
Completion release                 In arrival order, at most 4 completions
                                   waiting in the ordering engine, each
                                   released when the solver chooses.
``rq_pop``, ``bq_pop``             Only when the answer is offered.
=================================  ===========================================

3.2 Properties
--------------

The harness follows one allocation, chosen freely, from allocation to
retirement. It counts the answers delivered for it and the completions for
its tag that the ordering engine holds. A completion that is still waiting
for its epoch when the flush comes is one of these. The properties are
listed in the following table with their twins in ``trv_obreq_fv_chk``
(bound into every trv_obreq_tags).

====  ==========================================  ============================
No    Property                                    Concurrent twin
====  ==========================================  ============================
T1    The answer of a tag (read answer popped,    ``a_read_answer_once``,
      or configuration write B popped) is         ``a_config_answer_once``
      delivered at most once per allocation.
T2    A tag is retired only after exactly one     ``a_retire_clean``
      answer and when no completion for it is
      held by the ordering engine.
T3    A tag becomes answered only in the cycle    ``g_tag[*].a_answer_cause``
      after a release of a completion for it,
      a timeout for it or the flush.
T4    The flush answers every open tag in the     ``a_flush_answers``
      next cycle.
====  ==========================================  ============================

Together, T1 and T2 make every retired tag answered exactly once, and T3
names the cause. The watched tag stays allocated until it retires, so it is
freed once per allocation.

4 Inbound ordering and progress (trv_ord)
=========================================

4.1 Instance and environment
----------------------------

trv_ord is built with ``NUM_PORTS = 2``. The transmit queues (trv_ord_tx) are
replaced by ``dv/formal/trv_ord_tx_free.sv``, which accepts a peer copy in any
cycle chosen by the solver and drives every other output low. The ordering
rules depend on the transmit side only through peer acceptance, so this
stand-in covers every pacing the real queues can produce. The peer copy
engine, the epoch logic and all inbound queues are the shipped RTL.

The environment is restricted by the rules in the following table. Every
other input is free in every cycle, including ``relaxed``, ``port_running``,
``flush``, the read and completion consumers (``np_ready``, ``rel_ready``)
and the peer buffer grants.

=================================  ===========================================
Input                              Rule
=================================  ===========================================
``rst_n``                          Low in the first cycle, high afterwards.
``ibd``                            Class P, NP or Cpl. Posted kinds MEM, MSI,
                                   PEER and INTX, with a master destination
                                   for MEM and MSI and the other port for
                                   PEER. Length at most 128 DW.
Write name                         Address bits [2:0] name a write. A name is
                                   not reused while its write is in flight,
                                   which limits each port to 8 writes in
                                   flight.
``wr0_ready``, ``wr1_ready``       At most one port per cycle and master, and
                                   none while the master has 4 writes issued
                                   and not completed.
``wc0_*``, ``wc1_*``               A report only for a port with a write
                                   issued on that master and not completed.
                                   It carries the epoch and stream of the
                                   oldest such write (B responses of one AWID
                                   in order).
=================================  ===========================================

4.2 Properties
--------------

The harness follows one TLP, chosen freely at enqueue on either port (the
watched TLP). Its wait set is recorded at enqueue from the shadow of writes in
flight, by the ordering table of the Torrevieja-RC Interface Specification
(section 8), and a write leaves the set when it completes: B for a memory
write, acceptance or the drop for a port that is not running for a peer
write. Because the watched TLP can be any TLP, a property proved for it holds
for every TLP up to the depth.

For a write without RO the wait set holds only the earlier writes to the
other destinations while one of them has a write in flight, and nothing
otherwise. Earlier writes to its own destination are ahead of it in the same
queue (same AWID, or the in-order peer queue), which O2 checks. Reads, INTx
messages, and completions and MSI-window writes without RO wait for every
earlier write, or every earlier write of their stream with IDO.

The harness also records a hold set, which P1 uses. It is the set of earlier
writes that the RTL itself waits for, and it equals the wait set for every
TLP except a write without RO. Such a write is held for every earlier write
(of its stream with IDO) when the RTL makes it a barrier, and for nothing
otherwise. The RTL makes it a barrier only while another destination has a
write in flight and the uncovered bit of its own destination is set
(Torrevieja-RC Ordering Engine, section 2.2). The harness keeps its own copy
of the three uncovered bits of each port. A bit is set by the enqueue of a
write to another destination. It is cleared by the enqueue of a write to its
destination that the RTL makes a barrier and that does not have IDO, which
includes an MSI-window write without RO.

A write that is let go this way has an empty hold set, but its wait set can
still hold writes to the other destinations. O1 then shows that it is not
offered before they complete, because the barrier write ahead of it in its
queue waited for them. A cover shows that such a write is enqueued within
the depth. Its offer is first reached at step 11, which is outside the
order proofs (section 6).

The properties are listed in the following table with their twins in
``trv_ord_fv_chk`` (bound into every trv_ord_rx).

====  ==========================================  ============================
No    Property                                    Concurrent twin
====  ==========================================  ============================
O1    A read (``np_valid``), completion           ``a_np_order``,
      (``cpl_valid`` of the port), INTx release   ``a_cpl_order``,
      or write (``wrM_valid``, peer queue) is     ``a_intx_order``,
      offered only when its wait set is empty.    ``a_wr0_order``,
                                                  ``a_wr1_order``,
                                                  ``a_peer_order``
O2    A write is offered only at the head of      ``a_wr0_head``,
      its destination queue (enqueue order per    ``a_wr1_head``,
      destination).                               ``a_peer_head``
O3    A write issued is in flight and meant for   implied by O2 in
      the master or path that takes it.           simulation
P1    A TLP at the head of its queue whose hold   ``g_progress[*].
      set is empty is offered within 6 cycles     a_head_progress``
      (N = 6), counted from the first cycle in
      which both hold.
C1    Every epoch count equals the writes in      ``a_epoch_counts``
      flight with that epoch and stream, every    (nonzero flags only)
      destination count the writes in flight to
      that destination, and the uncovered bits
      of each port equal the harness copy.
====  ==========================================  ============================

O1 to O3 are checked with ``np_ready`` free by three proofs that differ
only in the kinds the watched TLP may have, so that they run on separate
cores: reads (``order_read``), completions and INTx messages
(``order_cpl``), and plain, MSI-window and peer writes (``order_write``). The
progress proof checks P1 with ``np_ready`` held low for the whole run, so
posted writes, completions, INTx messages and the first read of each port
must keep moving while no read is ever taken. P1 applies to barriers as
well, so every barrier is offered within N cycles of reaching the head of
its queue with its earlier writes complete. C1 has a proof of its own. The
simulation twin keeps its own uncovered bits for its progress check and has
no assertion that compares them with the RTL.

N = 6 comes from the release path of a write: one cycle for the counts to
update, one for the release pointer, up to two lost to the round-robin among
the three destination queues that share the descriptor store, and two for the
store read and the output register. The unit testbench reaches a wait of
5 cycles, and a run of the progress proof with N = 3 fails at step 7. The simulation twin also checks that every write completion names
the epoch and stream of the oldest write issued on its master
(``a_wc0_match``, ``a_wc1_match``).

The barrier decision of the shadow uses the writes in flight at the start of
the cycle, as the RTL does. A write enqueued in the cycle the last write of
another destination completes is therefore made a barrier, which the
Torrevieja-RC Ordering Engine (section 5.2) states as one needless wait.

5 Committed window (trv_regs and the routing decoders)
======================================================

5.1 Instance and properties
---------------------------

trv_regs is built with ``NUM_PORTS = 2`` and drives the active sets of both
ports into the units that route by them: two trv_obreq_decode instances (AR
and AW) and the receive header decoder of port 0 (trv_tlrx_decode). The
harness wires the s_axi decoders as trv_obreq does: ``hold`` is
``commit_pending``, and ``quiesce_ob`` is high only when neither decoder
holds a request. Every other input is free, including the APB and ECAM
requests that write the shadow sets, the s_axi address channels, the
decoded-request consumers, the sop beat and its header, and the quiesce
inputs of trv_tlrx. The proof is a k-induction, so it holds for every length
of run.

The properties are listed in the following table with their twins. R1 and R2
are bound into every trv_regs_port (``trv_regs_port_fv_chk``), R3 into
trv_regs (``trv_regs_fv_chk``), R4 into every trv_obreq_decode
(``trv_obreq_decode_fv_chk``) and R5 into every trv_tlrx_decode
(``trv_tlrx_decode_fv_chk``).

====  ==========================================  ============================
No    Property                                    Concurrent twin
====  ==========================================  ============================
R1    The active set of a port (its ``cfg_all``   ``a_active_at_commit``
      bundle) changes only in the cycle after
      ``commit`` of that port.
R2    After a commit the active set equals the    ``a_active_whole``
      whole shadow set of the commit cycle.
R3    ``commit`` is raised only while             ``a_commit_quiet``
      ``commit_pending`` and every quiesce input
      are high.
R4    An s_axi request is decoded against one     ``a_decode_one_set``
      commit count in every cycle from its first
      decode stage until it leaves the second.
R5    The routing fields of a received TLP        ``a_route_held``
      (class checks, store, kind, destination,
      peer port, non-posted kind, message
      decode, events) change only in the cycle
      after a sop.
====  ==========================================  ============================

R4 is checked in simulation in its full-size form: while a request is in the
first stage, or held in the second, the active sets of all ports are
unchanged in the next cycle.

5.2 What the proof covers
-------------------------

trv_obreq_decode decides in two stages: the windows, bus ranges and ECAM
decode in the first and the maximum payload size of the target port in the
second. R4 proves that no commit falls between them, for any s_axi traffic
and any commit timing. trv_tlrx_decode reads the active sets only in the sop
cycle and holds every routing field to the next sop (R5), and by R1 and R2
the sets it reads in that cycle are whole. A commit can therefore land
inside a TLP without changing its routing.

The proof does not contain trv_tlrx itself or the rest of trv_obreq. That
trv_tlrx passes ``cfg_all`` to nothing but trv_tlrx_decode, and that
trv_obreq routes only through its two decoders, rests on review of the RTL
and on the top-level test ``commit_queued_old_window``. Configuration that
does not route (completion timeout, error mode, read completion boundary) is
read by trv_obreq_tags and trv_dmar while traffic runs and is outside R4 and
R5.

6 What is not covered
=====================

The following are outside these proofs.

* Depth. The bounded proofs cover a few writes, barriers and epochs per
  port and a few allocations per tag, not long runs.
* The rest of trv_obreq (pool, answer formation, R and B channels) and its
  effect on when answers are popped.
* The bound of the containment target (32 answers within 100 cycles).
* The transmit queues and scheduler of trv_ord, the data paths and credit
  returns.
* Reset in mid-traffic. The bounded proofs start from one reset.
* The offer of a write without RO that was let go behind a barrier write to
  its own destination while a write to another destination was incomplete.
  A cover of that offer is not reached within depth 10 and was reached at
  step 11 in a single cover run to depth 14, which took 11 min. O1 therefore
  checks such a write only against an offer before step 10, and the second
  fault check of section 7 shows that an early offer of this kind is caught.
  A depth of 12 would contain the offer but does not fit the 600 s limit.
  In a single run of ``order_write`` on abc bmc3, step 11 alone was still
  undecided after 736 s.
* Relaxed mode is free, but no property checks the order of plain writes
  across masters in that mode, which belongs to the interconnect.

7 Fault checks
==============

Each harness was run against a copy of the RTL with one deliberate fault, to
show that its properties can fail. The faults and the results are given in
the following table.

=================================================  ============================
Fault                                              Result
=================================================  ============================
trv_ord_rx: the release check always passes        ``order_cpl`` fails O1 at
                                                   step 5, ``order_read`` at
                                                   step 6, ``order_write``
                                                   at step 7
trv_ord_epoch: the uncovered bits are never set    ``order_write`` fails O1
                                                   at step 6
trv_obreq_tags: a tag retires with a completion    ``tags`` fails T2 at step 5
still queued
trv_obreq_decode: ``busy`` ignores the second      a bounded run of the commit
stage                                              harness (depth 8) fails R4
                                                   at step 5
=================================================  ============================

8 Running the proofs
====================

``make formal`` runs the proofs listed in ``dv/formal/formal.mk`` in
parallel, ``FORMAL_JOBS`` at a time (the core count by default), each bounded
by ``FORMAL_TIMEOUT`` (600 s). It prints one line per proof with its status,
depth or induction length, engine and run time, followed by the step at which
each cover is first reached, and fails if any proof fails, errors, runs out
of time or is left undecided. The fragment also runs alone as
``make -f dv/formal/formal.mk formal BUILD=<folder>``. Each proof writes its
SymbiYosys folder and log under ``$(BUILD)/formal``, and a failed proof
leaves its trace there (``engine_0/trace.vcd``).

Each model is reduced before the solver sees it. The memories are mapped to
flops, the nets are split to single bits and everything outside the cone of
the assertions and assumptions is deleted, which removes the data paths.
The bounded proofs run on abc bmc3, which is several times faster here than
smtbmc. Its model is mapped to gates, and bits that the front end leaves
undefined (out-of-range part selects) are made free inputs, which can only
add behaviour. Induction and covers run on smtbmc with yices.
