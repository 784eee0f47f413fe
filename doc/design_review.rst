==========================================
Torrevieja-RC Design Review Record
==========================================

1 Findings
==========

The architecture was reviewed before any RTL by reviewers who had only the
requirements and the architecture. Each finding below was shown with a failing case
and led to the fix now in the specification. The covering column names the
test, model or proof that exercises the case, and says plainly where that
coverage is still partial or not yet written.

The findings of the first review are given in the following table.

==== ========================================== ======== ============================================ ============================================
No.  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ============================================
1    Data on master 0, then a flag without RO   high     A write without RO whose destination differs ``trv_ord_tb`` (oracle checks every released
     on idle master 1 completes first, and a             from another unfinished write is a barrier.  write), Murphi ``trv_ord_msg`` and
     core reads stale data. Same with a peer             Relaxed mode drops the rule. The masters     ``trv_ord_pipe``. Top-level test with slow B
     doorbell.                                           rely on same-AWID ordered observation.       on one master not yet written.
2    An MSI joins a full ring's open epoch and  high     32 epochs, a barrier never shares an epoch   Murphi models (full-ring hold and this
     waits for a write queued behind it.                 with a later write, a full ring holds        case are cover points), ``trv_ord_tb``
                                                         enqueue until the oldest epoch retires.      slow-B phase fills the ring on every port.
3    Buffer space held until B caps a port at   high     One disposal event per posted TLP, lines     ``ib_write`` (W busy figures) and
     70 %, messages and drops never free.                from a free list, credits at disposal.       ``main_mix`` (credits checked by the DLL
                                                                                                      model). The long credit-total run with
                                                                                                      dropped TLPs is not yet written.
4    Payload behind its header needs five reads high     Payload rotated to address lanes, headers in ``ib_write``: W channel busy figure on both
     for four W beats, W capped at 0.80.                 descriptors, one buffer per master at once.  masters.
5    A completion waiting for its epoch is      high     Per-tag answered bit, dead completions free  ``trv_obreq_tb`` (flush with dead
     answered by the flush and again at                  their own lines, a tag is free only when     completions), ``trv_obreq_chk`` answered-once
     release.                                            answered and no completion is queued.        assertion, Murphi ``trv_ord_msg`` cover.
6    Containment leaves the link up, so release high     ``link_disable`` per port, asserted by reset ``bringup`` (link held down until enabled).
     corrupts credits and tags.                          and through containment, one bring-up and    Release after each trigger not yet
                                                         release sequence.                            written.
7    A pulled drive that is a peer target, or a high     A port that is not running takes and drops   Not yet written.
     drive that stops returning credits, stalls          everything, transmit stall trigger,
     the other ports.                                    completion timer starts at queue.
8    A slow port takes most reorder slots.      medium   At most 32 slots and 256 lines of one master Not yet written at the top level.
                                                         per port.
9    Timed-out tags leak with the trigger off.  medium   A timed-out tag is reused after one more     ``trv_obreq_tb`` (timeouts racing
                                                         period, generation count in the tag.         completions, 40 tag reuses, late
                                                                                                      completions dropped).
10   Configuration reads to absent functions    high     Unclaimed configuration reads answer         ``trv_obreq_tb`` (unclaimed and absent
     fault or hang.                                      all-ones and writes OKAY, locally.           functions), ``ecam_hdr``. Full bus scan with
                                                                                                      an empty bay not yet written.
11   Assert_INTx overtakes the write before it. medium   INTx messages are barriers in the posted     ``trv_ord_tb`` (oracle checks every INTx
                                                         queue, the level changes at release.         release), ``main_mix`` (INTx levels against
                                                                                                      the model).
12   The flush owes R beats, not tags, and an   high     64 R beats and 64 pool lines per port        Reservation checked by ``trv_obreq_chk``.
     ID shared with a slow healthy port holds            reserved at issue, flush answers first on R  Containment target not yet measured.
     the answers.                                        and B, held IDs wait for other ports.
13   Reorder slots tied to aligned blocks halve medium   One AR per read up to 512 bytes, lines from  ``ib_read`` (unaligned 512-byte reads and
     the read rate for unaligned reads.                  a free list, boundaries from addresses.      the read rate figure).
==== ========================================== ======== ============================================ ============================================

2 Second Review
===============

A second reading of the architecture gave four more cases, given in the following
table.

==== ========================================== ======== ============================================ ============================================
No.  Failing case                               Severity Fix                                          Covered by
==== ========================================== ======== ============================================ ============================================
R1   W1 with RO on master 0, W2 with RO on      high     Per-destination unfinished counts. A write   Murphi ``make model-cex`` reproduces the case
     master 1, then W3 without RO on master 1            without RO skips the wait only when every    under the old rule, ``make model`` passes
     goes at once and is seen before W1.                 other destination has none.                  under the fix. Top-level tests
                                                                                                      ``ord_cex_*`` not yet written.
R2   A narrow 512-byte read of 128 beats can    high     Reads of more than 64 beats are answered     ``trv_obreq_tb`` (SLVERR for reads over 64
     never reserve its R beats and blocks s_axi.         SLVERR locally.                              beats).
R3   A write to a hung drive's configuration    high     Posted writes are sent at once and only      Not yet written.
     space holds doorbells for the other drives          their B keeps ID order. Reads and
     behind its ID.                                      configuration writes that must wait are
                                                         parked.
R4   An INTx message released after the trigger high     INTx levels are cleared on entry to          Not yet written.
     sets a level that no drive will clear.              containment and INTx releases are ignored
                                                         while the port is not running.
==== ========================================== ======== ============================================ ============================================
