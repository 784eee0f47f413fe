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
proofs. The commit and tag proofs are inductions and hold for every length
of run. The ordering proofs are bounded.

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

The proofs and their results from ``make formal`` in the ``.ci/run`` of
main commit 1d6f47c are given in the following table, except the two tasks
of trv_obreq, which were run again alone after T8 and L7 were added. A
bounded proof checks every run from reset up to its depth, counted in clock
cycles with the reset cycle as step 0, so a depth of D contains steps 0 to
D - 1. An induction holds for every length of run, and a cover run
searches up to its depth. The run time is wall-clock time from the start of
SymbiYosys to its end, with model preparation included, and the engine time
is the time that SymbiYosys records for the task in its status file. The
thirteen tasks ran eight at a time, each within a limit of 600 s, on 8 cores
shared with synthesis and two layout runs, and the two trv_obreq tasks ran
one at a time on the same machine.

==========================  ========  ===============  ===========  ========  ======  ======
Proof                       Property  Engine           Depth        Run time  Engine  Result
                                                                              time
==========================  ========  ===============  ===========  ========  ======  ======
``trv_ord_order_cpl``       O1-O3     abc bmc3 -c      10           165 s     112 s   pass
``trv_ord_order_intx``      O1-O3     abc bmc3 -c      10           169 s     121 s   pass
``trv_ord_order_write``     O1-O3     abc bmc3 -c      10           134 s     82 s    pass
``trv_ord_order_read``      O1-O3     abc bmc3 -c      10           125 s     82 s    pass
``trv_ord_order_late``      O1-O3     abc bmc3 -c      12           146 s     83 s    pass
``trv_ord_counts``          C1        abc bmc3 -c      7            105 s     61 s    pass
``trv_ord_progress``        P1        abc bmc3 -c      12           100 s     60 s    pass
``trv_ord_cover``           covers    smtbmc bitwuzla  cover to 10  70 s      43 s    pass
``trv_ord_cover_late``      cover     smtbmc bitwuzla  cover to 12  48 s      26 s    pass
``trv_obreq_tags``          T1-T8     smtbmc yices     induction 8  7 s       6 s     pass
``trv_obreq_cover``         covers    smtbmc yices     cover to 18  7 s       5 s     pass
``trv_regs_commit``         R1-R5     smtbmc yices     induction 4  10 s      5 s     pass
``trv_regs_cover``          covers    smtbmc yices     cover to 10  4 s       2 s     pass
==========================  ========  ===============  ===========  ========  ======  ======

Each proof is named by its SymbiYosys file and task, and the rest of this
document names it by the task alone (``order_late``). The longest task
(``order_intx``) took 169 s of its 600 s limit.

The cover statements and the step at which each is first reached in that
run are given in the following table. Each bounded depth is at least the
step of the deepest cover that its proof must contain plus the bound of
its property. The order proofs at depth 10 contain the full epoch ring (step 6) and four writes
outstanding on a master (step 9), and ``order_late`` at depth 12 contains
the offer of a write let go behind a barrier write (step 11). The progress
proof at depth 12 contains the full ring and a wait of N = 6 cycles after
it. The count proof at depth 7 contains the full ring but not four writes
outstanding. The inductions need no cover for their depth, and their covers
show that the harnesses reach the states named.

============================================================  ============  ====
Cover                                                         Harness       Step
============================================================  ============  ====
The watched barrier offered after its writes complete         trv_ord_fv    3
A dropped request leaving ahead of the watched read           trv_ord_fv    4
A write let go with writes to other destinations incomplete   trv_ord_fv    5
Full epoch ring holding an enqueue                            trv_ord_fv    6
Four writes outstanding on a master                           trv_ord_fv    9
That write offered once they are complete (``cover_late``)    trv_ord_fv    11
Flush while a completion of the watched tag is queued         trv_obreq_fv  4
Retirement of that tag after its dead completion              trv_obreq_fv  5
Every tag of the port allocated at once                       trv_obreq_fv  6
A timeout answer for the watched tag                          trv_obreq_fv  8
A tag allocated again after its timeout and cooling period    trv_obreq_fv  16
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
fields, the fields of each arriving completion (status, length, byte count,
lower address) and those of each released completion (poison, data) are
free in every cycle.

The environment is restricted by the rules in the following table.

=================================  ===========================================
Input                              Rule
=================================  ===========================================
``rst_n``                          Low in the first cycle, high afterwards.
``arrive_valid``                   Only for a pending tag of the current
                                   generation, with the tag bits above the
                                   generation zero, as trv_tlrx checks it,
                                   and with FINAL set as trv_tlrx sets it.
Completion release                 In arrival order, at most 4 completions
                                   waiting in the ordering engine, each
                                   released when the solver chooses.
``rq_pop``, ``bq_pop``             Only when the answer is offered.
``alloc_valid`` of a write         Never while a configuration write waits
                                   for its CfgWr to be queued.
=================================  ===========================================

3.2 Properties
--------------

The harness follows one allocation, chosen freely, from allocation to
retirement. It counts the answers delivered for it and the completions for
its tag that have arrived and are not yet released, which the harness holds
as trv_tlrx and the ordering engine would. A completion that is still
waiting for its epoch when the flush comes is one of these. The properties are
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
      held.
T3    A tag becomes answered only in the cycle    ``g_tag[*].a_answer_cause``
      after a release of a completion for it,
      a timeout for it or the flush.
T4    The flush answers every open tag in the     ``a_flush_answers``
      next cycle.
T5    A timeout never fires for a tag whose last  ``a_arrived_no_timeout``
      completion has arrived, nor in the cycle    (trv_obreq_chk),
      in which it arrives, and while such a tag   ``g_tag[*].a_ended_due``
      is unanswered it is not pending and that
      completion is still held.
T6    A configuration write B is not popped       ``a_config_answer_after_w``
      until its CfgWr is queued.
T7    A timeout never fires for a configuration   ``a_config_timer_at_queue``
      write whose CfgWr is not yet queued.
T8    The tag table applies a timeout to exactly  ``a_timeout_agrees``
      the tag picked, and only in the cycle in    (trv_obreq_chk)
      which ``trig_cto`` fires.
====  ==========================================  ============================

Together, T1 and T2 make every retired tag answered exactly once, and T3
names the cause. T5 keeps a tag ended by its completion from being answered
by the timer, and leaves its release to answer it. The watched tag stays allocated until it retires, so it is
freed once per allocation.

3.3 Induction
-------------

T1 to T8 alone are not inductive, because an unreachable state can hold a
tag twice in an answer order queue or a completion of a retired generation.
The harness therefore also asserts the lemmas in the following table, which
tie the tag table to its two order queues (trv_fifo) and to the completions
held by the environment. With them the proof closes by k-induction at
depth 8. The lemmas are proof aids on internal state and have no
concurrent twins.

====  ========================================================================
No    Lemma
====  ========================================================================
L1    Each order queue holds between 0 and 4 entries, and its write pointer
      equals its read pointer plus its count.
L2    An allocated tag whose answer has not been popped is held exactly once
      in the order queue of its kind (read answer or configuration write B),
      and no other tag is held there.
L3    An allocated tag whose answer has been popped is answered.
L4    Every completion held by the harness is for an allocated tag
      of the current generation, and ``queued_reg`` of each tag equals the
      number held for it.
L5    For the watched allocation, the answers delivered equal
      ``issued_reg``, the completions counted by the harness equal
      ``queued_reg``, and its kind is the one recorded at allocation.
L6    The harness copy of the write waiting for its CfgWr equals
      ``w_due_reg``, and a watched allocation that waits is that write.
      While it waits, the tag's age is zero and it is not cooling.
L7    While a pick is registered, ``expired_pick_reg`` is the one-hot of
      ``expired_index_reg`` and the copies of the bytes owed and the next
      address equal the entry of the pick, and without a pick
      ``expired_pick_reg`` is zero.
L8    Every tag in an order queue but the last records the tag queued after
      it (``bq_behind_reg``, ``rq_behind_reg``), and ``w_due_index_reg`` and
      ``rq_last_reg`` hold the last tag queued. While two or more reads are
      queued, ``rq_second_reg`` is the second of the read order and
      ``rq_next_valid`` is its answered state. The second entry is also
      checked in simulation (``a_read_order_second``).
====  ========================================================================

The cover run of the tag harness goes to depth 18, so that it also reaches
a tag allocated again after a timeout and the cooling period that follows
it.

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
                                   PEER, length at most 128 DW. Non-posted
                                   kinds MRd, UR and the drop of a malformed
                                   request, any length.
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

A dropped malformed request is no barrier and is never offered to
trv_dmar. It leaves the non-posted queue by itself while it returns its
credits, and the harness counts that leaving (``ret_nph``) as its pop and
the cycles in which it returns credits as its offer. A read behind it
therefore reaches the head of the queue only after it has left. The
simulation twin waits for the earlier writes before it expects a dropped
request to leave, as it does for a read, which can only leave a progress
check out.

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
queue waited for them. A cover shows that such a write is enqueued at step
5, but its offer is first reached at step 11, beyond the depth of the
general order proofs. The deep proof of section 4.3 checks that offer.

The properties are listed in the following table with their twins in
``trv_ord_fv_chk`` (bound into every trv_ord_rx, with the uncovered bits of
trv_ord_epoch connected by the binding).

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
      flight with that epoch and stream, every    (nonzero flags only),
      destination count the writes in flight to   ``a_uncovered``
      that destination, and the uncovered bits
      of each port equal the harness copy.
====  ==========================================  ============================

O1 to O3 are checked with ``np_ready`` free by four proofs that differ
only in the kinds the watched TLP may have, so that they run on separate
cores: reads and dropped requests (``order_read``), completions
(``order_cpl``), INTx messages (``order_intx``), and plain, MSI-window and
peer writes (``order_write``). The
progress proof checks P1 with ``np_ready`` held low for the whole run, so
posted writes, completions, INTx messages and the first read of each port
must keep moving while no read is ever taken. P1 applies to barriers as
well, so every barrier is offered within N cycles of reaching the head of
its queue with its earlier writes complete. C1 has a proof of its own. The
simulation twin keeps its own uncovered bits, set and cleared by the rule
above, uses them for its progress check and compares them with those of
trv_ord_epoch in every cycle (``a_uncovered``).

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

4.3 Deep proof of a write let go behind a barrier write
-------------------------------------------------------

The shortest run to the offer of a write let go behind a barrier write is
long because every step goes through the release pipeline: the write to the
other destination is enqueued after reset, released, read from the
descriptor store and completed (at the earliest in the cycle it is taken,
as a peer write dropped for a port that is not running), the barrier write
ahead is then released and offered, and the write behind it needs a second
read of the store. Its offer is first checked at step 11, so a proof must
have depth 12.

The general order proofs do not finish at that depth within the time limit,
so ``order_late`` checks O1 to O3 at depth 12 in a narrower environment,
given in the following table. Everything else is as in section 4.1.

=================================  ===========================================
Input                              Rule in ``order_late`` and ``cover_late``
=================================  ===========================================
``ibd`` of port 1                  Never valid.
``ibd`` of port 0                  Class P only, without IDO and with
                                   Requester ID bits [1:0] zero (stream 0).
``relaxed``                        Low on both ports.
Watched TLP                        A write of port 0 whose wait set is not
                                   empty and whose hold set is empty at
                                   enqueue.
=================================  ===========================================

Port 1 reaches the writes of port 0 only through the acceptance of the
shared masters, which ``wr0_ready`` and ``wr1_ready`` already vary freely,
and through the transmit side, which the stand-in replaces. Reads and
completions of port 0 act on its epochs only by closing an epoch or holding
at a full ring, which INTx messages and MSI-window writes, still driven, do
as well. The writes with IDO or of other streams, and the runs in relaxed
mode, are checked by ``order_write`` to depth 10 only.

The cover run ``cover_late`` shows that ``order_late`` is not vacuous. It
narrows the environment further, because a trace found there is also a trace
of the proof: no port is running (a peer write completes when it is taken),
and port 0 sends only memory and peer writes without RO. It reaches the
offer at step 11.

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

* Depth. The bounded ordering proofs cover a few writes, barriers and
  epochs per port, not long runs.
* The rest of trv_obreq (pool, answer formation, R and B channels) and its
  effect on when answers are popped.
* The bound of the containment target (32 answers within 100 cycles).
* The transmit queues and scheduler of trv_ord, the data paths and credit
  returns.
* Reset in mid-traffic. Every harness holds reset low only in the first
  cycle.
* The offer of a write let go behind a barrier write, at step 11 or later,
  when the write has IDO or another stream than 0, when reads, completions
  or relaxed mode are part of the run, or when port 1 carries traffic.
  ``order_late`` checks only the narrow environment of section 4.3. A run
  of ``order_write`` at depth 12 on abc bmc3 with its default solver did
  not decide step 11 within 736 s.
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
                                                   at step 7, ``order_late``
                                                   at step 9
trv_ord_epoch: the uncovered bits are never set    ``order_write`` fails O1
                                                   at step 6, ``order_late``
                                                   at step 8
trv_obreq_tags: a tag retires with a completion    ``tags`` fails T2 at step 5
still queued                                       in the base case of its
                                                   induction
trv_obreq_decode: ``busy`` ignores the second      a bounded run of the commit
stage                                              harness (depth 8) fails R4
                                                   at step 5
=================================================  ============================

The copy of trv_ord_epoch whose uncovered bits are never set was also built
into the unit ordering bench (trv_ord_tb, seed 1) with ``trv_ord_fv_chk``
bound, and the run stops at ``a_uncovered``. With the shipped RTL the same
build passes.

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
smtbmc, with CaDiCaL as its SAT solver (option ``-c``). On the model of
``order_late`` that solver took 82 s where the default solver of bmc3 took
322 s, in single runs on the same machine. The model is mapped to gates,
and bits that the front end leaves undefined (out-of-range part selects)
are made free inputs, which can only add behaviour. The inductions and the
cover runs of the tag and commit harnesses run on smtbmc with yices. The
cover runs of the ordering harness run on smtbmc with bitwuzla, which
reached the cover of ``cover_late`` in 45 s where yices took 112 s.
