==========================================
Torrevieja-RC Design Review Record
==========================================

1 Findings
==========

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the architecture. Each finding below was shown with a
failing case and led to the fix now in the specification. The last column
names the test, model or proof that exercises the case, and says plainly
where that coverage is still partial or not yet written. Tests named
without a qualifier are top-level tests run by ``make test``.

The findings of the first review are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Data on master 0, then a flag without RO on idle master 1 completes
       first, and a core reads stale data. The same with a peer doorbell.
     - high
     - A write without RO whose destination differs from another unfinished
       write of its port is a barrier. Relaxed mode drops the rule. The
       masters rely on same-AWID ordered observation.
     - ``dr01_dest_flag`` (slow B on master 0, flag on master 1, and a peer
       doorbell), ``trv_ord_tb``, Murphi ``trv_ord_msg`` and ``trv_ord_pipe``
   * - 2
     - An MSI joins a full ring's open epoch and waits for a write queued
       behind it.
     - high
     - 32 epochs, a barrier never shares an epoch with a later write, and a
       full ring holds enqueue until the oldest epoch retires.
     - ``dr02_ring_full_msi``, Murphi models (full-ring hold and this case
       are cover points), ``trv_ord_tb`` slow-B phase
   * - 3
     - Buffer space held until B caps a port at 70 %, and messages and drops
       never free their space.
     - high
     - One disposal event per posted TLP, lines from a free list, credits
       returned at disposal.
     - ``ib_write`` (W busy figures) and ``main_mix`` (the DLL model checks
       every TLP against the credits granted), ``np_malformed_credits``
       (malformed non-posted TLPs beyond the advertised credits on a port
       that stays up, every credit returned), ``trv_tlrx_tb`` (credit
       return of dropped TLPs), ``dr03_long_credit_run`` (40,000 cycles in
       which every DLL model always has TLPs to send, mixing posted writes
       with malformed, unsupported, poisoned, out-of-range and peer posted
       TLPs that are dropped, forwarded peer writes, messages and
       non-posted requests. Credits are counted at the pins, taken at each
       sop beat and returned by the ``rxfc_*_inc`` outputs. The returned
       total never exceeds the consumed total plus the advertisement in
       any cycle, and at the end every class is back at its advertised
       value on all four ports).
   * - 4
     - Payload stored behind its header needs five buffer reads for four W
       beats, so W is capped at 0.80.
     - high
     - Payload rotated to address lanes, headers in descriptors, one buffer
       per master at a time.
     - ``ib_write`` (W busy on both masters)
   * - 5
     - A completion waiting for its epoch is answered by the flush and again
       at its release.
     - high
     - Per-tag answered bit, dead completions free their own lines, a tag is
       free only when answered and no completion is queued.
     - ``trv_obreq_tb`` (flush with dead completions), ``trv_obreq_chk``
       answered-once assertion, Murphi ``trv_ord_msg`` cover point
   * - 6
     - Containment leaves the link up, so a release corrupts credits and
       tags.
     - high
     - ``link_disable`` per port, asserted by reset and through containment,
       one bring-up and release sequence.
     - ``ctn_each_trigger`` (release after each trigger with traffic),
       ``ctn_trigger_cycles`` (release after each trigger, with and without
       a TLP in progress, failing on the late stop after a completion
       timeout), ``ctn_linkdown_split_read``,
       ``reset_mid_traffic``, ``reset_first_cycle``, ``bringup``
   * - 7
     - A pulled drive that is a peer target, or a drive that stops returning
       credits, stalls the other ports.
     - high
     - A port that is not running takes and drops everything offered to it,
       a transmit stall trigger, the completion timer starts at queue.
     - ``ctn_each_trigger`` (transmit stall trigger) and
       ``dr07_pulled_peer``, in which port 2 is pulled while port 1 writes to
       its window. Ports 0, 1 and 3 lose 2.4, 1.1 and 2.2 % of the beats of
       the same traffic without the pull, and the later peer writes are
       dropped and logged.
   * - 8
     - A slow port takes most reorder slots.
     - medium
     - At most 18 slots and 144 lines of one master and 32 slots and 288
       lines of both per port, as review case R5 sets them. A port whose
       link keeps up and which holds nothing on the other master may use
       its whole total on one master.
     - ``dr08_slow_port_reads``: port 3 takes completions at a tenth of the
       link rate and shares master 1 with port 1, and stays within 18 reads
       and 144 lines of it, while ports 0 to 2, each reading from one
       master only, reach 97.4, 99.9 and 97.3 % of their link beat slots
       (seed 1, as in ``make test``).
       ``r5_half_rate_port`` covers the finding with reads spread over both
       masters, and ``r5_stuck_after_fast`` a port that passes its share of
       one master while its link is fast and is then held by its link.
   * - 9
     - Timed-out tags leak while the timeout trigger is disabled.
     - medium
     - A timed-out tag is reused after one more period, with a generation
       count in the tag.
     - ``dr09_timeouts_trigger_off``, ``cpl_late_after_reuse``,
       ``trv_obreq_tb``
   * - 10
     - Configuration reads to absent functions fault or hang.
     - high
     - Unclaimed configuration reads answer all-ones and writes OKAY,
       locally, and a port that is not running answers at once.
     - ``bus_scan_empty_bay``, ``ecam_hdr``, ``trv_obreq_tb``
   * - 11
     - Assert_INTx overtakes the write before it.
     - medium
     - INTx messages are barriers in the posted queue, and the level changes
       at release.
     - ``dr11_intx_after_write``, ``trv_ord_tb``, ``main_mix``
   * - 12
     - The flush owes R beats, not tags, and an ID shared with a slow
       healthy port holds the answers.
     - high
     - 64 R beats and 64 pool lines per port reserved at issue, flush
       answers first on R and B, held IDs wait for other ports.
     - ``ctn_target`` (32 reads with shared IDs answered in 97 cycles),
       ``ctn_window_loss`` (the ``ctn_target`` traffic run twice from reset,
       without and with the trigger, and the beats of ports 0, 2 and 3
       compared per window of 1,000 cycles from the trigger to 6,000 cycles
       after it. The test fails when any window of any of these ports
       loses 5 % or more), ``trv_obreq_chk`` reservation assertions
   * - 13
     - Reorder slots tied to aligned blocks halve the read rate for
       unaligned reads.
     - medium
     - One AR per read of up to 512 bytes, lines from a free list,
       boundaries from addresses.
     - ``ib_read`` (unaligned 512-byte reads and the read rate figure)

2 Second Review
===============

A second reading of the architecture gave four more cases, given in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - W1 with RO on master 0 and W2 with RO on master 1, then W3 without RO
       on master 1 goes at once and is seen before W1. IDO writes of two
       Requester IDs open the same hole.
     - high
     - Per-destination unfinished counts. A write without RO skips the wait
       when no other destination has unfinished writes, or when a barrier
       write on all streams to its own destination has been queued since
       the last write elsewhere.
     - ``ord_cex_dest_return``, ``ord_cex_dest_return_ido``,
       ``ord_cex_dest_return_msi``, ``make model`` (passes under the fix) and
       ``make model-cex`` (reproduces the case under the original rule)
   * - R2
     - A narrow 512-byte read of 128 beats can never reserve its R beats and
       blocks s_axi.
     - high
     - Reads of more than 64 beats are answered SLVERR locally.
     - ``trv_obreq_tb`` and ``r2_narrow_read`` (128 beats of 4 bytes answered
       SLVERR with no TLP, later reads of the same ID served)
   * - R3
     - A write to a hung drive's configuration space holds doorbells for the
       other drives behind its ID.
     - high
     - Posted writes are sent at once and only their B keeps ID order. Every
       other request that must wait is parked, root port header accesses and
       local answers included, and a parked write takes its W beats at once.
     - ``r3_hung_port_ids`` (doorbells of the hung ID and of others leave
       with the latency of the same traffic without the hung port, and only
       the B of the hung ID waits for its timeout), ``r3_side_queue_full``
       (the read address channel is held only once the hung port's class
       and the two decode stages are full, and with one entry free a read of
       another ID passes the parked ones), ``r3_parked_local`` (with a
       configuration write and a read of one ID hung at port 0, a root port
       header read and write, a read of an absent device and a two-beat
       write to a decode miss of that ID are parked without holding their
       address channels, other IDs and a header read of another ID keep
       their latency, the header keeps its old value until the timeout
       answers the ID, and R and B of the ID return in request order),
       ``trv_obreq_tb`` (header, absent device and decode miss accesses of a
       hung ID parked while other IDs and header accesses pass)
   * - R4
     - An INTx message released after the trigger sets a level that no
       drive will clear.
     - high
     - INTx levels are cleared on entry to containment, and INTx releases
       are ignored while the port is not running.
     - ``r4_intx_pulled_drive`` (drive pulled while Assert_INTA waits for a
       300-cycle B, INTA stays low through containment and after release)

3 Review of the Two-Bank Reorder Buffer
=======================================

The change to two reorder buffer banks per master was reviewed with the
requirements and the architecture only. The cases it gave are listed in the
following table. The rate figures are completion beats against link beat
slots, measured by the named tests with ``dv/scripts/run_tests.sh`` on
seed 1.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5
     - A port whose drive stops taking completions, or drains them at half
       the link rate, holds 32 reads and 256 lines of each master. Three
       ports reading aligned 512-byte blocks at the target need 36 to 44
       reads of a master and fall to 71 to 81 %.
     - high
     - At most 18 reads and 144 lines of a master per port, or the port's
       total of 32 reads and 288 lines on one master only while its link
       keeps up and it holds nothing on the other (a port counts as slow
       from reset until its link is seen to keep up), and a transmit head
       held by ``m_tx_ready`` counts toward the transmit stall trigger. A
       drive that stops after its link was fast keeps what its port holds
       until that trigger contains it.
     - ``r5_stuck_port`` (port 0 holds ``m_tx_ready`` low with reads on both
       masters while ports 1 to 3 read in phase, then its transmit stall
       trigger contains it and its eight held s_axi reads are answered once),
       ``r5_half_rate_port`` (port 0 paced at half the link rate),
       ``rd_contain_held_lines`` (port 0 contained while it holds reads on
       both masters, after which the four ports reach 64 aligned and 56
       unaligned reads of each master),
       ``r5_stuck_after_fast`` (port 0 reads from m_axi0 only at link rate,
       passes its share there and is then held by ``m_tx_ready``. It keeps
       32 reads of m_axi0 outstanding, and ports 1 to 3, reading in phase,
       take 73.6, 79.6 and 74.0 % of their link beat slots until the
       transmit stall trigger contains port 0, 6,002 cycles after its head
       was first held with a stall timeout of 6,000, and 99.99 to 100.02 %
       after it. The test holds ports 1 to 3 to the read target until the
       containment too, so it fails and is a known issue.)
   * - R6
     - Unaligned 512-byte reads at MPS 512 on four ports at 90 % ask 2.08 R
       beats a cycle of two channels that bring 2.0.
     - medium
     - None in the block. The ceiling of 86.5 % is specified, and the target
       is measured on the cases the channels can carry.
     - ``r6_unaligned_mps512``, a miss at the boundary listed in the known
       failures
   * - R7
     - With memory latency spread by 200 cycles, completions in request
       order hold the slots of later reads and the rate falls to 85 %.
     - medium
     - Completions of different requests of a port leave in the order their
       data is complete, the oldest first. The completions of one request
       stay in address order.
     - ``r7_latency_spread`` (latency uniform over 300 to 520 cycles), and
       the scoreboard, which takes completions of different reads in any
       order and those of one read only in address order
       (``rd_sb_any_order``)
   * - R8
     - A 2 KB read at offset 16 split into 512-byte pieces from its start
       takes 36 R beats for 33 lines.
     - low
     - Each AR ends on a completion boundary, as the RTL already did.
     - ``r8_read_2k_unaligned`` and ``ib_read_rate_unaligned_0`` (2 KB reads
       alone, R beats equal to the lines touched and no line fetched twice)

On the single-bank read engine, ``r8_read_2k_unaligned`` and
``rd_sb_any_order`` pass. ``r5_stuck_port``, ``r5_half_rate_port``,
``r6_unaligned_mps512``, ``r7_latency_spread`` and
``rd_contain_held_lines`` fail, each with its figures in the known
failures.

4 Review of Fair Read Issue and Contained Reads
===============================================

Two later changes were reviewed with the requirements and the architecture
only: the read issue arbiter, which shares the R channels between ports by
link need, and the drop of a contained port's queued reads at the issue
stage. The rate measure and the two-class round robin of the arbiter fit
one cycle at 425 MHz, ports at equal rates do not lock each other out, and
the 3-cycle transmit stop and the 100-cycle answer bound of containment
are unchanged. The cases found are given in the following table.

The arbiter that was built differs from the two classes reviewed. It gives
each port a credit of link beats and grants, round robin, among the ports
with the most credit, and every credit steps down while all candidates are
in credit (Torrevieja-RC Microarchitecture, section 4.5.2). A split into
ports in credit and the rest was dropped because, once the R channels are
full, every credit reaches its upper limit and the split gives equal turns
per read again. The built arbiter has not been through a separate review.
Its grant path was timed with the unit netlist of trv_dmar (``make
unit-sta``), with 666 ps of setup slack at WC.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9
     - Port 0 reads from one master only while its link keeps up, so it may
       hold its whole total of 32 reads there, and then its drive stops
       taking completions. Ports 1 to 3, reading in phase, need 36 to 44
       reads of that master, get 32 until the transmit stall trigger
       contains port 0, and fall to 74 to 80 % of their link beat slots.
     - high
     - None. A port reading from one master needs 26 to 29 reads in flight
       and three ports in phase up to 44, more than 64 together, so the
       total on one master is kept for normal streaming. The loss lasts
       until the stall timeout that software sets, and the Interface
       Specification, section 7, gives the rate in that window.
     - ``r5_stuck_after_fast``, which fails against the read target and
       stays in the suite as a known failure
   * - R10
     - A read of port 2 has won issue and holds reorder slot 17, and its AR
       waits for ARREADY when the trigger fires. Dropping the read either
       lowers ARVALID before the handshake, which AXI forbids, or gives
       slot 17 to port 3 while ARID 17 is still presented, so that the
       data of port 2 returns as completions of port 3.
     - high
     - Only reads that the issue arbiter has not taken are dropped. A taken
       read presents every AR of its split and its data is dropped as it
       returns, and only that return frees its slot, lines and entry.
     - ``r10_contain_ar_held`` (trigger while ARREADY is low and a read of
       another port waits on the same master, with every AR handshake
       checked and no ARID reused while outstanding),
       ``rd_contain_deep_queue``
   * - R11
     - A 2 KB read is split into four ARs, and the trigger fires after two
       were accepted while the third waits. Releasing the whole read frees
       two slots and 16 lines a second time when the accepted ARs return,
       and a counter that wraps hangs the port after its release. Freeing
       the entry at once lets returning data land on a reused entry.
     - medium
     - As for R10, a read once taken issues all its ARs, and its data is
       dropped as it returns.
     - ``r11_contain_split_read`` (trigger between the ARs of a split read,
       then the release and reads at the target on the same port)
   * - R12
     - Port 0 writes into the window of port 1 while port 1 is contained,
       and the write is discarded. If the credit is withheld, port 0 stays
       up and loses posted header credits for good. Likewise, a drive that
       sends a message after ``link_up`` rises and before the commit has
       it discarded, and its credit is lost until the next link-down.
     - medium
     - Only TLPs cut or discarded on the contained port's own stream while
       its link goes down keep their credits. Every other discarded TLP
       returns its credits at its disposal (Interface Specification,
       section 4.1).
     - ``r12_peer_write_contained`` and ``r12_message_before_commit``, each
       checking the credit totals after the commit
   * - R13
     - An unaligned 512-byte read takes 9 R beats and 9, 10 or 12 link beats
       at MPS 512, 256 or 128. Four ports at MPS 512, 512, 512 and 256 ask
       about 2.02 R beats a cycle at 90 % of their links, more than the two
       channels carry, yet only the mix of four ports at MPS 512 was listed
       as a ceiling. No issue rule can make up the difference.
     - medium
     - The Interface Specification, section 6.4, gives the R demand of
       each MPS and the ceiling of every mix above 2.0 beats a cycle, and
       the read target binds the mixes at or below it.
     - ``r13_unaligned_mix`` (the unaligned mix of MPS 512, 512, 512 and
       256, a known failure at its ceiling, and run on seeds 2001 to 2004
       of ``make test-sweep``), and every read rate test, which prints the
       R demand of its mix beside its rate

5 Review of the Read Issue Arbiter
==================================

The link credit arbiter of the read engine (trv_dmar_share) was reviewed
after it was built, against the Torrevieja-RC Microarchitecture, sections
4.5.1 and 4.5.2, and the Interface Specification, sections 4.1, 6.4 and 7.
The following were read in full: ``rtl/trv_dmar_share.v`` (lines 1 to 116),
``rtl/trv_dmar_issue.v`` (lines 1 to 796, with the hold stages and link
beats at lines 267 to 444, arbitration at lines 446 to 548 and reservations
at lines 550 to 610), ``rtl/trv_rr_arb.v`` (lines 1 to 33), the credit
limits in ``rtl/trv_defs.vh`` (lines 68 to 71), and the link credit and
stopped port assertions of ``dv/checkers/trv_dmar_chk.sv`` (lines 503 to
690 before this review).

No defect was found in the RTL. The credit is 12 bits signed, and the
lowest value formed before the clamp is -2047 (a pay of 1,023 beats at
-1024), so neither the pay nor the step-down wraps. The gain stops at 255
and the step-down at -1024. The comparisons are signed, and the grant is
one-hot and masked with ``port_running``. What was not checked was the
order of the grant. The only assertion on it read the arbiter's own
registered comparison, and the step-down model took the arbiter's own
candidate vector. Each new assertion was therefore tried on a one-line
fault in a copy of the RTL, and each fault also ran against the same tests
with the checker as it was before. The findings are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 33 20

   * - No.
     - Finding
     - Severity
     - Check or test
     - Status
   * - A1
     - Nothing checked that the grant goes to a port with the most credit,
       because ``a_grant_leads`` reads ``ahead_reg`` itself. An unsigned
       comparison of the credits, which ranks every port in debt above
       every port in credit, was not seen.
     - medium
     - ``a_grant_most_credit``, against the checker's own credit model one
       cycle old
     - Added. The unsigned comparison fails ``ib_read`` and
       ``r7_latency_spread``, which pass it with the former checker.
   * - A2
     - Nothing checked that a port held by its link is granted only while
       no other port is eligible.
     - medium
     - ``a_grant_in_group``, from the checker's own copies of the
       eligibility and ``backed_up``, one cycle old
     - Added. With the held group dropped, ``r5_half_rate_port`` fails.
       It and ``dr08_slow_port_reads`` and ``ib_read`` pass with the
       former checker.
   * - A3
     - Ties are not checked to go round robin, and a turn that is due is
       not checked to be taken. Only a one-hot grant within the request
       was asserted.
     - medium
     - ``a_grant_round_robin`` (the first tied port after the last winner),
       ``a_grant_when_due`` and ``a_take_spaced`` (no take in the cycle
       after a take)
     - Added. With the pointer held at port 0, ``ib_read`` and
       ``r7_latency_spread`` fail, and pass with the former checker.
   * - A4
     - The step-down model used the arbiter's own candidate vector and
       credits, so it followed any fault in them.
     - low
     - ``a_credit_model``, now stepped from the checker's group and model
       credits
     - Changed. With the held group dropped, ``ib_read`` and
       ``dr08_slow_port_reads`` fail here first.
   * - A5
     - The read tests never reach the lower credit limit. In
       ``ib_read_rate_unaligned_0``, ``r5_stuck_port``,
       ``r5_half_rate_port``, ``r7_latency_spread``,
       ``dr08_slow_port_reads`` and ``rd_contain_deep_queue`` (seed 1,
       counted with ``+DMAR_STATS``) credits sit at 255, ties are broken
       and held ports are granted, but no credit reaches -1024, so the
       clamp in ``a_credit_model`` had not run there.
     - low
     - ``rd_share_resume``
     - Port 0 is at -1024 for 2,776 cycles. A pay cut at the limit is
       still reached by no test.
   * - A6
     - A port whose link is held while the other ports stay in credit is
       not a candidate, so every step-down moves it and it reaches -1024.
       When its link resumes it wins no read until its credit has climbed
       to the others', up to 1,279 link beat slots, while its link has
       nothing to send. Section 4.5.2 describes this for a stopped drive,
       and the limits bound it.
     - low
     - ``rd_share_resume`` (first read within the time to send the held
       completions and to climb the whole credit range at one a link beat
       slot)
     - Passes. The held completions are sent by cycle 468 after the resume
       and the first new read is issued at cycle 1,837, against a bound of
       2,744, so port 0 waits about 1,370 cycles with nothing to send.
   * - A7
     - A port that stops running keeps its registered eligibility for one
       more cycle. If it alone has the most credit, the mask with
       ``port_running`` that section 4.5.1 describes leaves that cycle
       without a grant.
     - low
     - ``a_grant_when_due`` (the mask is part of the reference), count
       printed with ``+DMAR_STATS``
     - No change. Counted zero times in the tests of A5.
   * - A8
     - The grant path was not timed again in this review. Section 4.5.2 of
       the microarchitecture gives 676 ps of slack through the grant and
       692 ps into a credit, while section 4 above and the README give 666
       ps from ``make unit-sta``.
     - low
     - None
     - Figures to be reconciled.

The read tests were run on seed 1 with these assertions on. ``ib_read``,
the six ``ib_read_rate`` tests, ``r5_stuck_port``, ``r5_half_rate_port``,
``r7_latency_spread``, ``dr08_slow_port_reads``,
``rd_contain_held_lines``, ``rd_contain_deep_queue``,
``r10_contain_ar_held``, ``r11_contain_split_read``,
``r8_read_2k_unaligned``, ``rd_sb_any_order``, ``ib_read_line_reuse``,
``r2_narrow_read``, ``cov_mps_128``, ``zero_len_flush`` and
``rd_share_resume`` pass. ``r5_stuck_after_fast``, ``r6_unaligned_mps512``
and ``r13_unaligned_mix`` fail on their known rate misses and on no
assertion. The whole test list of ``make test``, 100 runs with
``rd_share_resume``, gives the same result: 97 pass and the same three
fail. The second seeds were not run, the grant path was not synthesized or
timed again, and no formal harness covers the arbiter.

6 Containment Release After a Late Link-Down
============================================

The containment unit was read again against the Interface Specification,
section 11, for a link that takes longer to fall than the settle count. The
case found is given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14
     - The port reached CONTAINED when its settle count ran out and nothing
       was owed, whether or not the data link layer had dropped the link.
       Software that set LINK_CTRL.EN again at once found the port
       CONTAINED with the old link still up. When the link then fell and
       came up again, posted writes were lost in the first window of the
       new link.
     - medium
     - CONTAINING moves to CONTAINED only once ``link_up`` is low, so an
       enable set again always finds the link down and brings it up with
       the limits given at the new link-up (Interface Specification,
       section 11).
     - ``ctn_reenable_link_late`` (link dropped late after
       ``link_disable``, enable set again at CONTAINED), and the checker
       assertion ``a_contained_link_down``

With the former RTL, ``ctn_reenable_link_late`` fails, reading CONTAINED
while the link is up and losing posted writes in window 3 of 4. With the
fix it passes on seeds 1, 2, 3 and 1001, and the containment, R10 to R12,
bring-up, outbound and commit tests of ``make test`` pass on seed 1.

7 Probe of Overlapping Containment
==================================

Three top-level tests were written from the Interface Specification, the
Ordering Engine document and the top-level ports, without the RTL bodies:
``probe_multi_contain`` (two ports contained within 6 cycles of each
other, two and then four links pulled in one cycle with reads owed, a hung
drive given more reads than it has tags, and split completions behind a
slow write), ``probe_commit_contain`` (commits of running ports during a
containment, and a port's own commit within 16 cycles of its trigger) and
``probe_link_flap`` (six surprise link-downs of one port under random
traffic). ``probe_commit_contain`` and ``probe_link_flap`` pass on seeds 1,
2, 3 and 1001. The two cases that ``probe_multi_contain`` found are given in the
following table. The test passes on seeds 1 and 1001. In both cases the
scoreboard finds every transaction answered once with the right data, so
neither loses or corrupts data, and each ends when a timeout or a B
response ends the wait.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R15
     - A drive hangs with its link up, and the CPU sends it 40 reads with
       distinct IDs for its 32 tags, then 24 reads to the other ports. The
       33rd read waits for a tag and holds the read address channel, so
       the other ports' reads wait until a tag of the hung port is free
       again, one completion timeout and one reuse hold later (7,839
       cycles with a 3,000-cycle timeout). Section 9.3 of the Interface
       Specification lets a hung drive delay only the IDs that it owes.
       At the reset timeout this holds every MMIO read of the block for
       several milliseconds.
     - high
     - A read to a port with no free tag, pool lines or R beats for it is
       parked in the read side queue, as a read that waits for its ID is,
       and issues when the port has room again. Up to 8 reads wait on one
       port there without holding the read address channel (Interface
       Specification, section 9.3, and R26 of section 9).
     - ``trv_obreq_tb`` (40 small and 16 large reads to a hung port, and
       reads in the own entries of another class beside a class without
       room), ``probe_multi_contain``
   * - R16
     - 32 reads of 512 bytes are each answered in eight completions of 64
       bytes while a write of the same port waits 500 cycles for its B.
       The completions wait behind the write (Ordering Engine, section
       2.2), and a completion queue of 32 entries, one per tag, fills.
       The port then holds ``s_rx_ready`` low until the B returns,
       and ``a_no_room_hold`` of the inbound checker fails. Section 2.1 of
       the Ordering Engine document states that no queue holds the
       receive stream, and completion credits are advertised as infinite.
     - medium
     - The completion queue has 128 entries, above the 96 completions
       that the 32 tags and the 64 reserved pool lines of a port allow
       (Ordering Engine, section 2.1). The completion chains of trv_obreq
       have the same depth.
     - ``probe_multi_contain`` (its split-read part), ``probe_link_flap``
       seed 17, which reaches the same assertion under random traffic,
       and ``trv_ord_tb``, which holds up to 96 completions in one port

8 Probe of the Ports Against the Interface Specification
========================================================

The top-level ports were driven against the Interface Specification and the
register map, without the RTL bodies, and the answers at the pins were
compared with what those documents give. Eight faults were found and are
given with their fixes in the following table as R17 to R24. R25 is a fault
in the reset gating inside the units, which the layout timing found.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - The completion of an outbound read is accepted on ``s_rx`` long
       before the timeout but waits inside the port behind a read that
       finds the epoch ring full, while B responses are held. Its arrival
       counted only when trv_ord took it, so the completion timer ran on
       and timed out a read whose data had arrived, and a containment
       flush in the wait logged the completion as UNEXP_CPL.
     - high
     - A completion arrives when its eop beat is accepted on ``s_rx``.
       trv_tlrx checks its tag and presents it to the tag table in the
       next cycle, which stops the timer. The flush answers such a read,
       and its completions are freed at their release as expected ones
       (Interface Specification, sections 10 and 11).
     - ``cpl_arrival_ring_full`` (configuration and memory reads on every
       port, timeout trigger off and on), ``cpl_arrival_contain`` (eop 36
       cycles before cycle 0 and in cycles 0, 1 and 2 of a link-down),
       ``trv_obreq_tb``, the arrival assertions of ``trv_tlrx_chk``, the
       ended tag assertions of ``trv_obreq_chk`` and property T5 of the
       tag table proof
   * - R18
     - A TLP with Fmt 101 and Type memory was classed as non-posted, and one
       with Fmt 110 or 111 as posted. It was logged as MALFORMED and still
       returned an NPH or PH credit, one above the advertisement.
     - medium
     - Every credit class needs Fmt bit 2 clear, also behind a prefix, so
       such a TLP makes no descriptor and returns no credit.
     - ``rx_reserved_fmt_credit`` (the three values on every port),
       ``trv_tlrx_tb``, ``a_reserved_fmt_no_class``
   * - R19
     - A poisoned MWr from a Requester ID outside the bus range logged
       POISONED instead of BUS_RANGE, and an IORd from outside the range
       logged UNSUP_REQ with BUS_RANGE.
     - low
     - Each check is gated by the checks above it, and every routing event
       by all of them (Interface Specification, section 6.2).
     - ``rx_check_priority``, ``trv_tlrx_tb``, ``a_check_event_alone``
   * - R20
     - A completion sent again while its read waits for the B of an
       earlier write was taken as expected, because the tag stayed expected
       until its first completion was released. It was freed without
       UNEXP_CPL and without a count.
     - low
     - A tag stops being expected when the completion that ends its read
       arrives.
     - ``cpl_repeat_unexpected``
   * - R21
     - A configuration write is accepted on AW while the transmit stream of
       its port is stalled, and its W beat is presented but not taken. The
       transmit stall trigger contains the port, and the flush answer left
       on B about 12 cycles later with ``s_axi_wvalid`` high and
       ``s_axi_wready`` low, which AXI4 forbids.
     - medium
     - The tag table holds the B of the one configuration write of a port
       that waits for its W beat until the beat is taken, whichever of the
       completion, the timer or the flush decides the answer.
     - ``ob_cfgwr_b_after_w``, the B before last W check of the CPU model
       in every top-level test, ``trv_obreq_tb``, ``a_b_after_w_last`` and
       property T6 of the tag table proof
   * - R22
     - With port 0 on buses 0x20 to 0x2F and the secondary bus of port 1 at
       0x25, bus 0x25 device 0 went to port 1 as a type 0 read and device 3
       was answered all-ones, although port 0 claims the bus.
     - medium
     - The decode picks the lowest port whose secondary bus or range holds
       the bus, and only then chooses the type for that port.
     - ``ob_bus_overlap`` (every overlap of two ranges, each bus read at
       devices 0 and 3 and written at device 0), ``trv_obreq_tb``,
       ``a_cfg_lowest_port``
   * - R23
     - A drive hangs with its link up after taking all 32 tags of its port.
       One more read to it waited for a tag at the head of the read issue
       stage, so the reads of every port waited until a tag of the hung
       port was freed by its timeout and reuse hold. The cause is that of
       R15.
     - high
     - A read to a running port with no free tag, or too few pool lines or
       R beats, is parked in the read side queue and leaves only while the
       port has room. Up to 8 requests wait on one port in each side queue
       (Interface Specification, section 9.3, and R26 of section 9). A configuration write to a running port with no free tag is
       taken with its W beat and parked in the write side queue in the same
       way, and its completion timer starts only when its CfgWr is queued,
       so a late W beat cannot time it out.
     - ``ob_read_tag_wait_hung_port`` (reads of the other ports and a root
       port header read answered at their usual latency),
       ``trv_obreq_tb`` (reads and configuration writes beside a port out
       of tags, a configuration write with a late W beat), and
       ``probe_multi_contain``, which gives the hung drive 8 reads over its
       tags
   * - R24
     - Reads answered in completions of 64 bytes, each behind a slow write
       of the same port, filled the inbound completion queue of 32 entries
       and held the receive stream. The cause is that of R16.
     - medium
     - The completion queue has 128 entries per port, above the 96 that
       64 reserved pool lines and 32 tags allow (Ordering Engine, section
       2.1).
     - ``ib_split_cpl_queue`` (32 reads of 512 bytes in eight completions
       each, with ``s_rx_ready`` held only by a full epoch ring)
   * - R25
     - Handshakes inside the units were gated with ``rst_n``, which put
       ``rst_n`` on one-cycle paths between units. The reset exception of
       the synthesis timing hid those paths, and layout timed them and
       missed setup in trv_dmaw by about 670 ps.
     - medium
     - The gates inside the units are removed, and trv_top gates every
       ready, valid and credit output of the block once (Interface
       Specification, section 13). Synthesis times every path from
       ``rst_n`` with no exception.
     - ``reset_mid_traffic``, ``reset_first_cycle``, the reset checker of
       trv_top, and the timing of ``make synth``

9 Review of the Side Queue Wait Classes
=======================================

A drive that hangs with its link up was given more requests than its tags
at the top-level ports, and the side queues of 4 entries, shared by every
port, filled (R26). The side queues were then divided by wait class, and
that plan was reviewed by working cases through the Interface
Specification, section 9.3, and the Microarchitecture, section 5.1, without
the RTL. The findings are given in the following table. Severity is that
of the failing case under the plan as it was reviewed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R26
     - A drive hangs with its link up and 32 reads take all its tags. Eight
       more 4-byte reads to it follow, then reads of a healthy port and a
       root port header read. Reads 5 and 6 of the eight were held in the
       decoder behind the full read side queue, and the seventh held the
       read address channel until the timeout and reuse hold of the hung
       port, so the other reads were answered about 14,500 cycles late.
       Configuration writes held the write channels in the same way.
     - high
     - Each side queue holds 16 entries, divided among five wait classes
       (one per port and one for the other destinations) with 2 own
       entries each and 6 shared, so up to 8 requests wait on one port
       while every other class keeps its own 2 (Interface Specification,
       section 9.3).
     - ``probe_hung_reads``, ``probe_hung_config_writes``,
       ``probe_hung_read_limit`` (the ninth read holds the channel),
       ``probe_two_hung_ports``, ``probe_hung_random``,
       ``r3_side_queue_full``, ``probe_multi_contain``, ``trv_obreq_tb``
   * - R27
     - With one class per entry, decided at the push, a read whose ID owed
       a local answer counted against the class of the other destinations
       and then waited for room at a hung port. Eight IDs that each sent a
       local configuration read and then a read to the hung port filled
       that class and the shared entries, and the next request of the
       other destinations held the read address channel until the
       timeout.
     - high
     - An entry counts against exactly one class: that of its ID's parked
       entries, else the port that its ID owes when that is not its own
       destination, else its own port for a read or configuration write to
       a running port, else the other destinations (Interface
       Specification, section 9.3). Requests whose IDs owe a hung port and
       that are sent to a healthy one count against the hung port alone,
       so 8 of them park and the healthy port keeps its own entries.
     - ``probe_hung_local_ids``, ``probe_hung_owed_reads``,
       ``probe_hung_owed_config_writes``, ``r3_side_queue_full`` and
       ``trv_obreq_tb`` at 4 and 2 ports, the class assertions of the
       trv_obreq checker
   * - R28
     - One AWID sends a configuration write, two held posted writes, a
       root port header write and one more held posted write. If the
       count of every held posted write went to the oldest run of its ID,
       as section 5.1 of the Microarchitecture said, the first run would
       answer three B responses and the second none.
     - low
     - The count goes to the oldest run of the ID that still waits for
       the TLPs of a joined write, as the RTL already did, and section 5.1
       of the Microarchitecture now says so.
     - ``ob_held_posted_b_order``
   * - R29
     - Small reads with other IDs keep every tag and pool line of a
       healthy port busy, and an aligned 512-byte read parks for lack of
       lines. The side queue picked the younger small reads that fit each
       time two lines were freed, so the large read waited as long as the
       small ones came.
     - medium
     - Reads that wait for room at one port leave in request order. The
       side queue picks a read to a port only while no older entry to it,
       free by its ID, lacks room.
     - ``ob_large_read_room_order``, ``a_read_room_order``
   * - R30
     - A stream of reads keeps every tag of a busy port taken, and a
       configuration write to it parks for a tag. A read can take each
       freed tag in the cycle before the write's claim, so the write can
       wait as long as the stream runs.
     - medium
     - No fix. A write sent into such a stream has been answered, and its
       wait is measured and listed in the README known issues.
     - ``ob_cfgwr_busy_port`` (165 cycles from AW to B)
   * - R31
     - Section 9.3 said that two further reads are taken into the decoder
       behind a read that cannot park. The decoder stages and the decoded
       request queue hold two requests, the held read among them.
     - low
     - One more read is taken behind it.
     - ``r3_side_queue_full``, ``probe_hung_read_limit``
   * - R32
     - Section 9.3 gave 252 held posted writes (4 entries of 63), which
       the 16 entries no longer bound.
     - low
     - Up to 1,008 held posted writes (16 entries of 63).
     - None, a figure of section 9.3

10 Review of the Tag Table and R Stage Timing
=============================================

The register stage on R and the tag table paths that leave one cycle
after a release (Torrevieja-RC Microarchitecture, section 5.1) were
reviewed in the same way, from the documents alone. The findings are given
in the following table. R33 and R34 do not come from these changes, and
R34 has no fix.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R33
     - An answer already on R is sent whole before the flush answers of a
       contained port. A locally answered read of 256 beats (ARLEN 255,
       over 512 bytes) that starts on R in the cycle before a trigger
       delays every flush answer of the port by 256 cycles, and two ports
       contained together with 64 R beats owed each need 128 cycles. The
       requirements ask for the 32 outstanding requests to be answered
       within 100 cycles.
     - high
     - Flush answers take R after the beat in progress, and an answer of
       another ID resumes after them (Interface Specification, section
       10). The last of 32 flush answers is on R 36 cycles after cycle 0
       with a 64-beat or 256-beat answer on R at the trigger. Two ports
       contained with 64 R beats owed each still need 128 cycles of R,
       which is listed in the README known issues.
     - ``unit:trv_obreq_tb:1`` (flush answers ahead of a long answer in
       progress), ``ctn_flush_behind_long_r``
   * - R34
     - A read's pool lines return to the port's room when its tag is
       retired, and they are freed as its R beats are issued. With RREADY
       held low after the first beats of an answer, new reads can take
       the lines that are still held, and their completions then wait for
       room and hold ``s_rx_ready``.
     - medium
     - No fix. The port's room would have to return each line as it is
       freed.
     - None, listed in the README known issues
   * - R35
     - The figures of 8 cycles to R and 97 cycles to answer the flush were
       first measured on a copy without the tag table change.
     - low
     - Measured again on main with both changes (README, section 2).
     - ``ob_read``, ``ctn_target``, ``ctn_window_loss``


11 Review of the One-Class Side Queue and the Flush Interleave
==============================================================

The rule that a parked request counts against one wait class, the room
freed one cycle after an entry leaves, and the flush answers that
interleave with an answer on R (Torrevieja-RC Interface Specification,
sections 9.3, 10 and 11) were reviewed from the requirements and the
documents alone. The findings are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 7 30 23

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R36
     - Port 3 hangs with its 32 tags held. IDs 1 to 8 each read port 0
       and then port 3, so rule 2 charges the eight reads to port 3 to
       the class of port 0, where they stay after port 0 answers. ID 9
       then reads port 0 and port 1, and its read to port 1 finds the
       class of port 0 full and holds the read address channel.
     - medium
     - No fix. The rule is kept and section 9.3 states the case. The
       channel is held until the healthy port answers the ID, 55 cycles
       in the test. Listed in the README known issues.
     - ``probe_hung_owed_then_full``,
       ``probe_hung_owed_then_full_config_writes``
   * - R37
     - An answer of port 1 is paused by the flush answers of port 2, and
       port 1 is then contained. If the paused answer were granted again
       from the head of its queue, its ID would get repeated beats, and
       if it were skipped, the queue of port 1 would never move.
     - high
     - The R stage never grants a paused answer from its queue, and the
       paused answer resumes in the idle cycles between flush answers.
       Its read keeps the answer decided at its last completion (section
       10).
     - ``ctn_paused_port_contained``, the paused cases of
       ``unit:trv_obreq_tb``, assertion ``a_r_paused_not_granted``
   * - R38
     - Four ports lose their links in one cycle with 32 one-beat reads
       owed by each. The 128 answers share one R channel, so they cannot
       all be given within 100 cycles.
     - medium
     - No fix. Section 11 states the bound for one port at a time, and
       the case is listed in the README known issues.
     - ``ctn_four_ports_at_once`` (129 to 132 cycles, a known failure)
   * - R39
     - One port owes 31 one-beat reads and one of 33 beats, its whole R
       beat budget. With one flush answer every second cycle, the last
       RLAST came 101 cycles after an ERR_FATAL trigger.
     - medium
     - The tag table shows the read behind the head of each answer
       queue, so the answers of one port leave back to back. The last
       RLAST now comes at 70 cycles.
     - ``ctn_multi_beat_flush``, ``unit:trv_obreq_tb_edge``
   * - R40
     - A held posted write is admitted to join the run of its ID in the
       cycle before that run gives its last B and leaves.
     - high if not guarded
     - None needed. The run keeps the joined write, and every write gets
       one B in AW order with the added write swept from 4 cycles before
       to 4 cycles after the last B of the run.
     - ``ob_held_posted_join_edge``
   * - R41
     - Every read counts against a port, so the class of the other
       destinations of the read side queue is never used, and at most 14
       reads park, not 16.
     - low
     - Section 9.3 states 14.
     - None, a figure of section 9.3
   * - R42
     - Without containment, a timed-out tag is held for one more period,
       so a read that waits for room can wait up to two and a half
       periods, not two.
     - low
     - Section 9.3 corrected.
     - None, a figure of section 9.3

