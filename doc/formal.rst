================================
Torrevieja-RC Formal Proofs
================================

1 Design of the proofs
======================

The proofs run SymbiYosys on reduced instances of the units whose correctness
rests on ordering, ownership and atomic update: the inbound ordering engine
(trv_ord, 2 ports), the outbound tag table (trv_obreq_tags, 32 tags) and the
register block (trv_regs, 2 ports). Each proof has a harness,
``dv/formal/<unit>_fv.sv``, that instantiates the unit, drives its inputs from
a free environment restricted by assumptions, keeps auxiliary registers (a
shadow of the writes in flight or of one watched tag) and checks immediate
assertions. ``make formal`` runs every proof into ``$(BUILD)/formal`` and
fails if any proof fails, errors, runs past its timeout or is left undecided.

Every proved property is also written as concurrent SVA in a bound checker,
``dv/checkers/<unit>_fv_chk.sv``, which the top-level Verilator build picks up
with the other checkers. The checker keeps its own shadow, sized for the full
block (4 ports, 128 writes per master, 32 tags per port), so the same rules
are checked in every simulation run.

2 Results
=========

The proofs and their last results are given in the following table. Every
proof but the last is a bounded model check from reset, and its depth is the
number of clock cycles checked, the first cycle being the reset cycle. The
commit proof is a k-induction of depth 4, which holds for every run length.
Run times are wall-clock on one core, model preparation included.

==================  =====================  ==========  =====  ========  ========
Proof               Harness                Engine      Depth  Run time  Result
==================  =====================  ==========  =====  ========  ========
trv_ord order       trv_ord_fv             smtbmc      10     221 s     pass
                                           bitwuzla
trv_ord progress    trv_ord_fv,            smtbmc      10     221 s     pass
                    ``np_ready`` held low  bitwuzla
trv_ord counts      trv_ord_fv,            smtbmc      8      184 s     pass
                    count assertions on    bitwuzla
trv_obreq tags      trv_obreq_fv           smtbmc      15     204 s     pass
                                           bitwuzla
trv_obreq cover     trv_obreq_fv           smtbmc      20     14 s      reached
                                           bitwuzla
trv_regs commit     trv_regs_fv            smtbmc      4      3 s       pass
                                           bitwuzla
==================  =====================  ==========  =====  ========  ========

The depths are set by the run time. A step beyond these depths costs about
twice the previous one, and the limit for one proof is about five minutes.
The whole set takes about 14 minutes.

3 Inbound ordering (trv_ord)
============================

3.1 Instance and environment
----------------------------

trv_ord is built with ``NUM_PORTS = 2``. The transmit queues (trv_ord_tx) are
replaced by ``dv/formal/trv_ord_tx_free.sv``, which accepts a peer copy in any
cycle chosen by the solver and drives every other output low. The ordering
rules depend on the transmit side only through peer acceptance, so this
stand-in covers every pacing the real queues can produce. The peer copy
engine, the epoch logic and all inbound queues are the shipped RTL.

The environment is restricted by the rules in the following table. Every
other input is free in every cycle, including ``relaxed``, ``port_running``,
the read and completion consumers (``np_ready``, ``rel_ready``) and the peer
buffer grants.

=================================  ===========================================
Input                              Rule
=================================  ===========================================
``rst_n``                          low in the first cycle, high afterwards
``ibd``                            class P, NP or Cpl. Posted kinds MEM, MSI,
                                   PEER, INTX with a master destination for
                                   MEM and MSI and the other port for PEER.
                                   Length at most 128 DW.
Write name                         address bits [2:0] of a write name it. A
                                   name is not reused while its write is in
                                   flight, which limits each port to 8 writes
                                   in flight.
``wr0_ready``, ``wr1_ready``       at most one port per cycle and master, and
                                   none while the master has 4 writes issued
                                   and not completed
``wc0_*``, ``wc1_*``               a report only for a port with a write
                                   issued on that master and not yet
                                   completed. It carries the epoch and stream
                                   of the oldest such write (B responses of
                                   one AWID in order).
=================================  ===========================================

3.2 Properties
--------------

The harness follows one TLP, chosen freely at enqueue on either port (the
watched TLP). Its wait set is recorded at enqueue from the shadow of writes in
flight, by the barrier table of the Torrevieja-RC inbound ordering engine
(section 2.2), and a write leaves the set when it completes: B for a memory
write, acceptance or the drop for a port that is not running for a peer
write. Because the watched TLP can be any TLP, a property proved for it holds
for every TLP up to the depth.

The properties are listed in the following table with their twins in
``trv_ord_fv_chk`` (bound into every ``trv_ord_rx``).

====  ==========================================  ============================
No    Property                                    Concurrent twin
====  ==========================================  ============================
O1    A read (``np_valid``), completion           ``a_np_order``,
      (``cpl_valid`` of the port), INTx release   ``a_cpl_order``,
      or MSI-window write (``wrM_valid``) is      ``a_intx_order``,
      offered only when its wait set is empty.    ``a_wr0_order``,
      Plain and peer writes that are barriers     ``a_wr1_order``,
      are checked the same way.                   ``a_peer_order``
O2    A write is offered only at the head of      ``a_wr0_head``,
      its destination queue (enqueue order per    ``a_wr1_head``,
      destination).                               ``a_peer_head``
O3    A write issued is in flight and meant for   (implied by O2 in
      the master or path that takes it.           simulation)
P1    A TLP at the head of its queue whose wait   ``g_progress[*].
      set is empty is offered within 6 cycles     a_head_progress``
      (N = 6), counted from the first cycle in
      which both hold.
C1    Every epoch count equals the writes in      ``a_epoch_counts``
      flight with that epoch and stream, and      (nonzero flags only)
      every destination count the writes in
      flight to that destination (counts task
      only).
====  ==========================================  ============================

The progress proof holds ``np_ready`` low for the whole run, so it shows that
posted writes, completions, INTx messages and the first read of a port keep
moving while no read is ever taken. The order proof checks P1 as well, with
``np_ready`` free.

N = 6 comes from the release path of a write: one cycle for the counts to
update, one for the release pointer, up to two lost to the round-robin among
the three destination queues that share the descriptor store, and two for the
store read and the output register. At depth 10 the proof passes with N = 4
and fails with N = 2, because no trace that short has all three destination
queues competing. The unit testbench with the simulation twin reaches a wait
of 5 cycles, where N = 4 fails, so N is set to 6 in both. The simulation twin
also checks that every write completion names the epoch and stream of the
oldest write issued on its master (``a_wc0_match``, ``a_wc1_match``).

The barrier decision of the shadow uses the writes in flight at the start of
the cycle, as the RTL does. A write enqueued in the cycle the last write of
another destination completes is therefore made a barrier, which the
Torrevieja-RC inbound ordering engine (section 5.2) states as one needless
wait.

3.3 What is not covered
-----------------------

The following are outside these proofs.

* Depth. Ten cycles from reset cover a few writes and barriers per port,
  enough for the write, barrier and B sequences of one and two epochs but not
  for long chains of epochs.
* The full ring. Eight writes in flight per port never fill the 32-epoch
  ring, so the enqueue hold is not reached. The Murphi models and the unit
  testbench cover it.
* The transmit queues and scheduler, the data paths and credit returns.
* Reset in mid-traffic. The proofs start from one reset.
* The relaxed mode is free, but no property checks the ordering of plain
  writes across masters in that mode, which belongs to the interconnect.

4 Tag answers (trv_obreq)
=========================

4.1 Instance and environment
----------------------------

The proof is run on trv_obreq_tags, the per-port tag table of trv_obreq,
with the shipped 32 tags. The tag count is not a build option
(``TRV_TAG_IDX_W`` is fixed in the shared definitions), so the proof cannot be
run at 4 tags. Each port has its own tag table and shares no tag state with
the others, so one table stands for every port.

The environment is restricted by the rules in the following table. The
configuration (timeout, error mode), the flush, allocation requests and their
fields, and the fields of each released completion (status, poison, length,
byte count, data) are free.

=================================  ===========================================
Input                              Rule
=================================  ===========================================
``rst_n``                          low in the first cycle, high afterwards
``cpl_end_ok``                     only for a pending tag of the current
                                   generation, as trv_tlrx checks it
Completion release                 in arrival order, at most 4 completions
                                   waiting in the ordering engine, each
                                   released when the solver chooses
``rq_pop``, ``bq_pop``             only when the answer is offered
``posted_push``                    only with room, never in a cycle that
                                   allocates a configuration write
``posted_done``                    only for a posted write still open
=================================  ===========================================

4.2 Properties
--------------

The harness follows one allocation, chosen freely, from allocation to
retirement. It counts the answers delivered for it and the completions for
its tag that the ordering engine holds. The properties are listed in the
following table with their twins in ``trv_obreq_fv_chk`` (bound into every
``trv_obreq_tags``).

====  ==========================================  ============================
No    Property                                    Concurrent twin
====  ==========================================  ============================
T1    The answer of a tag (read answer popped,    ``a_read_answer_once``,
      or configuration write B popped) is         ``a_config_answer_once``
      delivered at most once per allocation.
T2    A tag is retired only after its one         ``a_retire_clean``
      answer and when no completion for it is
      held by the ordering engine.
T3    A tag becomes answered only in the cycle    ``g_tag[*].a_answer_cause``
      after a release of a completion for it,
      a timeout for it or the flush.
T4    The flush answers every open tag in the     ``a_flush_answers``
      next cycle.
====  ==========================================  ============================

Two cover points confirm that the proof reaches a flush while a completion
for the watched tag waits in the ordering engine, and the retirement of that
tag after the dead completion is released. The cover task reaches both.

4.3 What is not covered
-----------------------

The following are outside this proof.

* The rest of trv_obreq (decode, pool, answer formation and R and B
  channels) and its effect on when answers are popped.
* Depth. Fifteen cycles cover a few allocations, completions and a flush, and
  a timeout only with a short programmed period.
* The bound of the containment target (32 answers within 100 cycles).

5 Commit of the active set (trv_regs)
=====================================

5.1 Instance and properties
---------------------------

trv_regs is built with ``NUM_PORTS = 2``. Every input is free, including the
APB and configuration requests that write the shadow sets and the quiesce
inputs of the other units. The proof is a k-induction, so it holds for every
length of run. The properties are listed in the following table with their
twins, bound into trv_regs (``trv_regs_fv_chk``) and into every
trv_regs_port (``trv_regs_port_fv_chk``).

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
====  ==========================================  ============================

5.2 What is not covered
-----------------------

The requirement that no TLP is routed under a half-committed window also
needs trv_tlrx and trv_obreq to take every configuration-dependent decision of
one TLP or request in one cycle, or to hold ``quiesce`` while a decision is
part way through. trv_tlrx raises ``quiesce`` as soon as ``commit_pending`` is
high, so a commit can fall between the sop and the eop of a TLP in progress.
That is safe only if every routing field is captured at sop. No proof of
trv_tlrx or trv_obreq with trv_regs has been run, so this half of the
property rests on review and simulation.

6 Fault checks
==============

Each harness was run once against a copy of the RTL with one deliberate fault,
to show that its properties can fail. The faults and the results are given in
the following table.

=================================================  ============================
Fault                                              Result
=================================================  ============================
trv_ord_rx: the release check always passes        order proof fails O1 at
                                                   step 5. The simulation twin
                                                   ``a_cpl_order`` fires in the
                                                   trv_ord unit testbench.
trv_obreq_tags: a tag retires with a completion    tags proof fails T2 at
still queued                                       step 5
=================================================  ============================

7 Running the proofs
====================

``make formal`` runs the proofs listed in ``dv/formal/formal.mk`` one after
the other. The fragment also runs alone as
``make -f dv/formal/formal.mk formal BUILD=<folder>``. Each proof writes its
SymbiYosys folder and log under ``$(BUILD)/formal``, and a failed proof leaves
its trace there (``engine_0/trace.vcd``). ``FORMAL_TIMEOUT`` (600 s) bounds
each proof.

Each model is reduced before the solver sees it. The memories are mapped to
flops, the nets are split to single bits and everything outside the cone of
the assertions and assumptions is deleted, which removes the data paths.
