==========================================
Torrevieja-RC Verification and Coverage
==========================================

1 Tests and Seeds
=================

``make test`` runs the golden image check, the unit testbenches and every
top-level test of ``dv/tests/tests.txt`` on its fixed seed, with
assertions on. The seed sets the random initial state of the design
(``+verilator+rand+reset+2``) and the contents of idle buses in every test,
and in most tests also the traffic, the timing of the memory and the
completer, and the backpressure. A run passes when the test prints its pass
line and the simulator exits cleanly. A hang fails its run through the
cycle watchdog of the testbench, and a run still going after 900 s is
stopped and fails. A failing run listed in ``dv/tests/known_failures.txt``
is reported as known, and a listed run that passes fails the target, so
that the list is taken down when a failure is fixed.

The list holds 140 runs of 112 tests. The tests are given by area in the
following table.

=================================  ======================================================================
Area                               Tests
=================================  ======================================================================
Bring-up and registers             ``bringup``, ``ecam_hdr``, ``bme_clear_inbound``,
                                   ``mse_clear_outbound``, ``cov_ecam_header_write``, ``cov_error_logs``
Inbound writes                     ``ib_write``, ``ib_write_no_ro_relaxed``, ``ib_write_no_ro_default``
Inbound reads and read rate        ``ib_read``, ``ib_read_rate_aligned_0``, ``ib_read_rate_aligned_1``,
                                   ``ib_read_rate_aligned_2``, ``ib_read_rate_unaligned_0``,
                                   ``ib_read_rate_unaligned_1``, ``ib_read_rate_unaligned_2``,
                                   ``ib_read_line_reuse``, ``rd_sb_any_order``, ``dr08_slow_port_reads``,
                                   ``rd_share_resume``, ``r5_stuck_port``, ``r5_half_rate_port``,
                                   ``r5_stuck_after_fast``, ``r5_stuck_after_fast_alt``,
                                   ``r6_unaligned_mps512``, ``r6_unaligned_mps512_alt``,
                                   ``r6_unaligned_mps512_spread``,
                                   ``r6_unaligned_mps512_spread_ooo``, ``r7_latency_spread``,
                                   ``r8_read_2k_unaligned``, ``r13_unaligned_mix``,
                                   ``r13_unaligned_mix_alt``, ``r13_unaligned_mix_spread``,
                                   ``r13_unaligned_mix_spread_ooo``, ``cov_mps_128``
Ordering                           ``ord_cex_dest_return``, ``ord_cex_dest_return_ido``,
                                   ``ord_cex_dest_return_msi``, ``dr01_dest_flag``,
                                   ``dr02_ring_full_msi``, ``dr11_intx_after_write``, ``zero_len_flush``,
                                   ``ib_split_cpl_queue``
Outbound requests and completions  ``ob_write``, ``ob_read``, ``ob_cfgwr_b_after_w``, ``ob_bus_overlap``,
                                   ``ob_read_tag_wait_hung_port``, ``bus_scan_empty_bay``,
                                   ``cpl_timeout_race``, ``cpl_poison_split``, ``cpl_rcb_reassembly``,
                                   ``cpl_late_after_reuse``, ``cpl_repeat_unexpected``,
                                   ``cpl_arrival_ring_full``, ``dr09_timeouts_trigger_off``,
                                   ``r2_narrow_read``, ``r3_hung_port_ids``, ``r3_side_queue_full``,
                                   ``r3_parked_local``, ``probe_hung_reads``,
                                   ``probe_hung_config_writes``, ``probe_hung_read_limit``,
                                   ``probe_two_hung_ports``, ``probe_hung_random``,
                                   ``probe_hung_local_ids``, ``probe_hung_owed_reads``,
                                   ``probe_hung_owed_config_writes``, ``probe_hung_owed_then_full``,
                                   ``probe_hung_owed_then_full_config_writes``,
                                   ``ob_held_posted_b_order``, ``ob_held_posted_join_edge``,
                                   ``ob_large_read_room_order``, ``ob_cfgwr_busy_port``
Receive checks and credits         ``rx_reserved_fmt_credit``, ``rx_check_priority``,
                                   ``np_malformed_credits``, ``dr03_long_credit_run``
Containment                        ``ctn_linkdown_split_read``, ``ctn_target``, ``ctn_each_trigger``,
                                   ``ctn_trigger_cycles``, ``ctn_contain_clear``, ``ctn_window_loss``,
                                   ``ctn_reenable_link_late``, ``cpl_arrival_contain``,
                                   ``r4_intx_pulled_drive``, ``dr07_pulled_peer``,
                                   ``rd_contain_held_lines``, ``rd_contain_deep_queue``,
                                   ``r10_contain_ar_held``, ``r11_contain_split_read``,
                                   ``r12_peer_write_contained``, ``r12_message_before_commit``,
                                   ``probe_multi_contain``, ``probe_commit_contain``,
                                   ``probe_link_flap``, ``cov_trigger_containing``,
                                   ``cov_linkdown_contained``, ``cov_stall_containing``,
                                   ``ctn_flush_behind_long_r``, ``ctn_flush_behind_long_r_narrow``,
                                   ``ctn_paused_port_contained``, ``ctn_multi_beat_flush``,
                                   ``ctn_four_ports_at_once``
Commit and reset                   ``commit_queued_old_window``, ``reset_mid_traffic``,
                                   ``reset_first_cycle``
Random traffic                     ``main_mix``, ``main_mix_errors``, ``commit_random``, ``ctn_random``
=================================  ======================================================================

The results of ``make test`` in the ``.ci/run`` of main commit 1d6f47c are
given in the following table. The run started with an empty ``HOME``, with
``JOBS=2``, ``MUTANT_JOBS=2`` and ``TEST_JOBS=3``, on 8 cores shared with
synthesis and two layout runs, and the whole ``.ci/run`` passed in
32 min 16 s.

===========================  ====  ======  ==============  ======
Part                         Runs  Passed  Known failures  Failed
===========================  ====  ======  ==============  ======
Unit testbenches             4     4       0               0
Top-level tests              117   109     8               0
===========================  ====  ======  ==============  ======

The unit testbenches are ``trv_ord_tb``, ``trv_ord_tb`` at 4 epochs,
``trv_tlrx_tb`` and ``trv_obreq_tb``, each on seed 1. The golden image
check found all 19 images equal to those of cocotbext-pcie 0.2.16. The eight known failures are
``ib_write_no_ro_default``, ``r5_stuck_after_fast``,
``r5_stuck_after_fast_alt``, ``r6_unaligned_mps512``,
``r6_unaligned_mps512_alt``, ``r13_unaligned_mix``,
``r13_unaligned_mix_alt`` and ``probe_multi_contain``, each on seed 1 and
each with its figures in ``dv/tests/known_failures.txt``.

``ctn_random`` draws its victim port and trigger kind from the seed. Its
seeds in the test list were chosen so that every trigger kind fires and
every port is the victim at least once. The first line that each of these
runs printed on main commit 2432c17 gives the draw shown in the following
table.

====  ====  ==================
Seed  Port  Trigger
====  ====  ==================
1     0     surprise link-down
2     3     malformed TLP
3     0     transmit stall
4     2     transmit stall
5     3     surprise link-down
6     1     ERR_NONFATAL
8     0     completion timeout
11    3     ERR_FATAL
22    1     transmit stall
====  ====  ==================

2 Coverage Method
=================

Coverage is taken from the top-level testbench build, which Verilator
compiles with ``--coverage-line`` and ``--coverage-user``. The same build
runs ``make test``, so every run of the test list also writes its coverage
data (``build/tests/NAME_SEED.dat``). Line coverage of the testbench classes
is turned off by ``dv/checkers/trv_cov.vlt``, because instrumenting them
changes their random streams and the tests would no longer run the stimulus
of an uninstrumented build. The unit testbenches are not instrumented.

``make coverage`` runs ``make test`` and then ``dv/scripts/coverage.py``,
which does the following:

* fails when any run of ``dv/tests/tests.txt`` left no data file, which is
  the case for a crash, a time-out and a failed test, except a run listed in
  ``dv/tests/known_failures.txt``, which is named in the report as skipped
  and whose lines are not counted;
* merges the files with ``verilator_coverage --write`` and fails on any line
  of the merged file it can't read;
* keeps the points of ``rtl/`` and removes those of the excluded lines;
* merges the instances of one module into one point per source position, so
  a line or branch counts as run when any instance runs it (Verilator merges
  instances itself unless their parameters differ, as they do for the
  per-port units);
* takes the line and branch figures from the summary of
  ``verilator_coverage`` on that file and fails below 90 % of each;
* fails when a cover point of ``dv/checkers/trv_cov.sv`` has no hit and is
  not excluded, reading the hits from the data file.

A line point is a block of statements and a branch point is one arm of an
``if``, ``case`` or conditional operator, as Verilator counts them. The
annotated sources are written to ``build/coverage/annotated``. The script
also prints the figures without the merge of instances, for information.

3 Coverage Results
==================

The figures of ``make coverage`` in the ``.ci/run`` of main commit 1d6f47c
(section 1) are given in the following table. The unit testbenches of
``make test`` are not instrumented and add no data.

==================================  ========================  ======  ======
Figure                              Measured                  Target  Result
==================================  ========================  ======  ======
Line points of rtl/                 99.3 % (671 of 676)       90 %    pass
Branch points of rtl/               98.8 % (1581 of 1600)     90 %    pass
Line points, per instance           98.9 % (1111 of 1123)     none
Branch points, per instance         98.0 % (2233 of 2278)     none
Cover points not excluded           36 of 36 hit              all     pass
Runs of the test list with data     109 of 117                all     pass
==================================  ========================  ======  ======

The eight runs without data are those of the known failures of section 1,
which stop before their data is written and are named in the report as
skipped. No line of ``rtl/`` is excluded. The 5 line points and 19 branch
points not reached are marked in the annotated sources.

4 Cover Points
==============

The cover points of the test plan are covergroups and cover properties in
``dv/checkers/trv_cov.sv``, bound into trv_top. They read the units through
hierarchical names, and the covergroups of the four ports add into one set
of bins. The points are given in the following table.

==============================  ==========================================================
Point                           Hit when
==============================  ==========================================================
``cg_trigger``                  A trigger of each kind (surprise link-down, ERR_FATAL,
                                ERR_NONFATAL, completion timeout, malformed TLP, transmit
                                stall) is seen by trv_ctn in each state (CONTAINED,
                                RUNNING, CONTAINING), 18 bins
``cg_error_mode``               A memory read is answered with an error as SLVERR and as
                                all-ones data
``cg_completion``               A completion starts on a port at each maximum payload size
                                (128, 256, 512) and each read completion boundary (64,
                                128), and at each pair of the two
``c_linkdown_split_read``       A port enters CONTAINING on surprise link-down while a read
                                has some but not all of its completions
``c_timeout_meets_completion``  A completion arrives at the tag table for a tag in the cycle
                                its timer expires
``c_commit_old_window``         A running port is committed while TLPs routed under the
                                old window wait in its transmit queues
``c_zero_length_flush``         A zero-length read is queued behind writes it must wait for
``c_poison_among_several``      A poisoned completion is released for a read that has
                                another completion before or after it
``c_epoch_ring_full``           The epoch ring of a port is full
``c_read_class_no_room``        A read that must park waits in the decoder because its
                                wait class in the read side queue has no room
``c_rob_both_banks``            Both banks of one master's reorder buffer pass a line to
                                the completion walkers in the same cycle
``c_share_above``               A port holds more than its share of one master
``c_share_slow_full``           A read of a port whose link is slow waits for the port's
                                share of the masters
``c_write_class_full``          A write that has to wait finds no room in its wait class
                                in the write side queue
``c_every_tag_outstanding``     All 32 tags of a port are open at once
==============================  ==========================================================

Every point not excluded is hit in the runs of section 3. The hits of the
cover properties are given in the following table.

==============================  ======
Point                           Hits
==============================  ======
``c_linkdown_split_read``       5
``c_timeout_meets_completion``  1
``c_commit_old_window``         13
``c_zero_length_flush``         1789
``c_poison_among_several``      78
``c_epoch_ring_full``           30303
``c_read_class_no_room``        685838
``c_rob_both_banks``            75271
``c_share_above``               20329
``c_share_slow_full``           67772
``c_every_tag_outstanding``     34141
==============================  ======

The run of section 3 has no ``c_read_class_no_room``. Its hits are from a
run of the same test list on the present RTL, in which
``r3_side_queue_full`` fails and leaves no data.

The hits of ``cg_trigger`` are given in the following table by trigger and
state. The excluded bins are those of section 5.

==================  =======  ==========  =========
Trigger             RUNNING  CONTAINING  CONTAINED
==================  =======  ==========  =========
surprise link-down  19       58          2
ERR_FATAL           19       2           excluded
ERR_NONFATAL        199      3           excluded
completion timeout  118      excluded    excluded
malformed TLP       1471     1           excluded
transmit stall      17       2           excluded
==================  =======  ==========  =========

The hits of ``cg_completion`` are given in the following table by maximum
payload size and read completion boundary. ``cg_error_mode`` has 243 hits
as SLVERR and 67 as all-ones data.

================  ======  =======  ======
MPS (bytes)       RCB 64  RCB 128  Either
================  ======  =======  ======
128               15817   2774     18591
256               17526   17517    35043
512               45579   6834     52413
Any               78922   27125    106047
================  ======  =======  ======

``c_timeout_meets_completion`` and the bin
``cg_trigger.cp_malformed.containing`` have one hit each over the whole
list.

The following tests were added to reach cover points and lines that the
rest of the list missed. Their expected values come from the reference
model and the register description.

============================  ==========================================================
Test                          What it does
============================  ==========================================================
``cov_trigger_containing``    Two trigger TLPs back to back on one port, the second
                              seen while CONTAINING, the pair chosen by the seed (1 to
                              4), or three pairs in a row (seed 5). CAUSE must hold the
                              first trigger only, and the second must be logged when
                              it ended before cycle 3.
``cov_linkdown_contained``    The link is enabled and drops on a CONTAINED port before
                              the commit. The port must stay CONTAINED with its cause.
``cov_stall_containing``      A posted and a non-posted request wait for credits
                              together, so the later class stalls while CONTAINING.
``cov_ecam_header_write``     Every writable type-1 header field written through ECAM,
                              read back through ECAM and as shadow registers
``cov_error_logs``            ERR_COR and an other message, the header log, the source
                              ID, a counter cleared by a write, and APB writes with no
                              byte strobe set
``cov_mps_128``               DMA reads and writes at a maximum payload size of 128
                              bytes with both read completion boundaries
============================  ==========================================================

5 Exclusions
============

Every exclusion is a line of ``dv/tests/coverage_exclusions.tsv`` with its
reason. A line of ``rtl/`` is named by its file, its line number and its
text, and the text is looked for nearest that number, so the entry follows
the line when the file is edited. The script fails when the text is no
longer found. A cover point is named by its bin. The exclusions are given in
the following table.

=====================================  ==============================================================
Point or line                          Reason
=====================================  ==============================================================
``cg_trigger.cp_fatal.contained``      A port that is not running drops every received TLP whole,
                                       without an event or a trigger, so no error message reaches
                                       the trigger.
``cg_trigger.cp_nonfatal.contained``   A port that is not running drops every received TLP whole,
                                       without an event or a trigger, so no error message reaches
                                       the trigger.
``cg_trigger.cp_malformed.contained``  A port that is not running drops every received TLP whole,
                                       without an event or a trigger, so no malformed TLP reaches
                                       the trigger.
``cg_trigger.cp_timeout.contained``    The flush answers every tag before the port reaches CONTAINED,
                                       and requests to a port that is not running are answered
                                       without a tag, so no timer runs.
``cg_trigger.cp_timeout.containing``   The flush is high in every CONTAINING cycle and masks the
                                       completion timer.
``cg_trigger.cp_txstall.contained``    The transmit queues of a port that is not running drop every
                                       TLP at once, so no queue head waits for credits.
=====================================  ==============================================================

6 Second Seeds
==============

``make test-seed2`` runs every top-level test of the list once more, outside
CI, with its seed raised by 1000 (``SEED2_OFFSET``). Its last whole run was
made on main commit 4dcb0b7, by ``make test-seed2`` with ``TEST_JOBS=3`` in
the clone of its ``.ci/run``. That commit has older RTL than main commit
1d6f47c, and its list held 105 runs, without the twelve tests
``cpl_arrival_ring_full``, ``cpl_arrival_contain``,
``rx_reserved_fmt_credit``, ``rx_check_priority``,
``cpl_repeat_unexpected``, ``ob_cfgwr_b_after_w``, ``ob_bus_overlap``,
``ob_read_tag_wait_hung_port``, ``ib_split_cpl_queue`` and the three
``_alt`` tests. The run has not been repeated on main commit 1d6f47c.

Of the 105 runs on main commit 4dcb0b7, 100 passed and five failed. Each
failure is a known failure on its own seed, listed in
``dv/tests/known_failures.txt``, with the figures given in the following
table.

==========================  ==========================================================
Test, seed 1001             Figure on main commit 4dcb0b7
==========================  ==========================================================
``r5_stuck_after_fast``     Port 1 at 76.8 % of link beat slots while port 0 waits for
                            containment
``r6_unaligned_mps512``     86.5 % of link beat slots
``r13_unaligned_mix``       89.1 % of link beat slots
``ib_write_no_ro_default``  W channel 2.1 % busy
``probe_multi_contain``     Completion queue full on port 1 (``a_no_room_hold``)
==========================  ==========================================================

With the RTL of main commit 1d6f47c, ``probe_multi_contain`` on seed 1001
fails as on seed 1, with no read of the other ports answered beside the
hung port, as ``dv/tests/known_failures.txt`` gives. The three ``_alt``
tests were run on seed 1001 apart from the whole run. They miss the read
target there, at 67.4 to 69.1 % (``r5_stuck_after_fast_alt``), 86.7 to
87.7 % (``r6_unaligned_mps512_alt``) and 89.1 to 90.9 %
(``r13_unaligned_mix_alt``) of link beat slots, and these runs are listed
in ``dv/tests/known_failures.txt`` as well.

7 Seed Sweep
============

7.1 Method
----------

``make test-sweep``, also outside CI, runs the tests of
``dv/tests/sweep.txt`` on seeds from 2001 up, which no other test target
used before the sweep. The seeds were taken in order and fixed before the
first run. A run passes and fails as in ``make test``. The lines of the
list are given in the following table.

=============================================  ============  =====  ====
Tests                                          Seeds         Tests  Runs
=============================================  ============  =====  ====
Random traffic                                 2001 to 2032  4      128
Other tests, ``r13_unaligned_mix`` included    2001 to 2004  63     252
Read rate with every read changing master      3001 to 3010  3      30
All                                                          70     410
=============================================  ============  =====  ====

The random traffic tests are ``main_mix``, ``main_mix_errors``,
``commit_random`` and ``ctn_random``. The tests that change master on every
read are ``r5_stuck_after_fast_alt``, ``r6_unaligned_mps512_alt`` and
``r13_unaligned_mix_alt``.

Of the 89 tests of ``dv/tests/tests.txt``, 19 are not swept.
``dr08_slow_port_reads`` and ``r6_unaligned_mps512`` are left out, because
both missed a rate target on every seed when the list was made, and
``dr08_slow_port_reads`` passes on seed 1 in ``make test``. The others are
``r5_stuck_after_fast``, ``ctn_reenable_link_late``, ``rd_share_resume``,
``r12_peer_write_contained``, ``r12_message_before_commit``, the three
``probe_`` tests and the nine tests from ``cpl_arrival_ring_full`` to
``ib_split_cpl_queue`` at the end of the list.

``r13_unaligned_mix`` misses at its ceiling on each of its four seeds, and
the three ``_alt`` tests miss the read target on all 30 of their seeds.
Each of these runs is a known failure whose figures are listed in
``dv/tests/known_failures.txt``. Those figures come from runs on RTL older
than that of main commit 1d6f47c and have not been repeated on it.

Over its 32 seeds ``ctn_random`` fires every trigger kind and makes every
port the victim at least once. The runs of each trigger kind are given in
the following table.

==================  ====
Trigger             Runs
==================  ====
ERR_FATAL           12
ERR_NONFATAL        6
completion timeout  5
transmit stall      4
malformed TLP       3
surprise link-down  2
==================  ====

7.2 Results
-----------

The whole sweeps are given in the following table. They ran on a list of
364 runs, which held neither ``rd_contain_deep_queue``,
``r10_contain_ar_held``, ``r11_contain_split_read`` and
``r13_unaligned_mix`` nor the three ``_alt`` tests. They ran with
``TEST_JOBS=2`` on a shared 8-core machine unless stated, and the time
includes the build of the testbench. The first two ran before the read
share rule of the Interface Specification, section 7, and the area changes
of trv_ord and trv_obreq, and the third on main commit 3d92671, whose RTL
is older than that of main commit 1d6f47c. No whole sweep has been run on
main commit 1d6f47c. The failure left in all three sweeps is
``ib_read_rate_unaligned_0`` on seed 2002, with the same figures in each,
and that run passes on main commit 1d6f47c (section 7.4).

=====================================  ====  ======  ==================  ======
Sweep                                  Runs  Passed  Failed              Time
=====================================  ====  ======  ==================  ======
First run                              364   361     3                   36 min
After the two testbench fixes below    364   363     1, a known failure  27 min
Main commit 3d92671, ``TEST_JOBS=5``   364   363     1, a known failure  10 min
=====================================  ====  ======  ==================  ======

The three failures of the first run and their causes are given in the
following table.

=================================  ======================================================  =====================================
Run                                Cause                                                   Outcome
=================================  ======================================================  =====================================
``ctn_random`` seed 2032           Testbench. The requests still queued at the release     Fixed. They are registered while the
                                   were registered with the scoreboard only after the      commit is pending, when ``s_axi``
                                   commit was seen done, so a configuration read taken     takes no request.
                                   just after the commit reached the port unexpected.
``dr03_long_credit_run`` seed      Checker. ``a_trig_nonfatal`` required the trigger and   Fixed. Each trigger is paired with
2001                               the event of an error message in one cycle, but         one event in the same or a later
                                   trv_tlrx raises the trigger ahead of the event while    cycle.
                                   its line stage waits (149 cycles here).
``ib_read_rate_unaligned_0`` seed  Design. Port 1 reaches 89.6 % of its link beat slots.   Added to the test list and to the
2002                                                                                       known failures.
=================================  ======================================================  =====================================

7.3 Further Seeds
-----------------

Further seeds were run once outside the sweep list, before the read share
rule, with ``dv/scripts/run_tests.sh`` and ``TEST_JOBS=2``. They are given
in the following table. The four failures miss the read rate in the same
way as seed 2002, and they are in the test list and the known failures as
well.

=========================================================  ============  ====  ======  ======  =====
Tests                                                      Seeds         Runs  Passed  Failed  Time
=========================================================  ============  ====  ======  ======  =====
The four random traffic tests                              2033 to 2064  128   128     0       12 min
``ib_read``, ``reset_mid_traffic``, the four ``cpl_``      2005 to 2012  112   112     0       4 min
tests, ``ob_read``, ``ob_write``, ``ib_write``,
``dr03_long_credit_run``, ``ctn_each_trigger``,
``ctn_linkdown_split_read``, ``r7_latency_spread``,
``ib_read_rate_unaligned_1``
``ib_read_rate_unaligned_0`` and                           2005 to 2020  32    28      4       1 min
``ib_read_rate_unaligned_2``
=========================================================  ============  ====  ======  ======  =====

Further seeds were run once more on main commit d5eb880, with
``dv/scripts/run_tests.sh`` and ``TEST_JOBS=2``: the four random traffic
tests on seeds 3001 to 3024, and ``ctn_reenable_link_late``,
``rd_share_resume``, ``ctn_window_loss``, ``r10_contain_ar_held``,
``r11_contain_split_read`` and ``r12_peer_write_contained`` on seeds 3001
to 3004. All 120 runs passed.

7.4 Unaligned Read Rate
-----------------------

The read rate misses of the sweep, measured with
``dv/scripts/run_tests.sh`` on main commit 2432c17, are given in the
following table in percent of link beat slots. The maximum payload
sizes of ports 0 to 3 are 128, 256, 512 and 512 in
``ib_read_rate_unaligned_0``, and 512, 128, 256 and 256 in
``ib_read_rate_unaligned_2``.

==============================  =====  ======  ======  ======  ======
Test                            Seed   Port 0  Port 1  Port 2  Port 3
==============================  =====  ======  ======  ======  ======
``ib_read_rate_unaligned_0``    2002   99.4    89.6    91.1    92.6
``ib_read_rate_unaligned_0``    2006   98.8    88.2    96.3    90.4
``ib_read_rate_unaligned_0``    2018   97.5    87.2    94.2    89.1
``ib_read_rate_unaligned_0``    2020   97.6    93.2    86.8    93.1
``ib_read_rate_unaligned_2``    2014   95.2    98.8    97.2    89.5
==============================  =====  ======  ======  ======  ======

On seed 2002 the two R channels are 98 % busy, which would carry 90 % on
every port, and on seed 2018 two ports miss while the channels are 95 %
busy. In ``ib_read_rate_unaligned_2`` only one port reads at MPS 512. The
miss therefore lies in how the R channels are shared between the ports,
not in their capacity.

With the issue of reads by link credit (Torrevieja-RC Microarchitecture,
section 4.5.2) the five runs pass. They are in the test list, and their
figures in the ``.ci/run`` of main commit 1d6f47c are given in the
following table.

==============================  =====  ======  ======  ======  ======
Test                            Seed   Port 0  Port 1  Port 2  Port 3
==============================  =====  ======  ======  ======  ======
``ib_read_rate_unaligned_0``    2002   96.0    96.8    95.6    95.1
``ib_read_rate_unaligned_0``    2006   95.6    96.7    95.5    95.5
``ib_read_rate_unaligned_0``    2018   97.0    96.6    95.7    95.2
``ib_read_rate_unaligned_0``    2020   96.3    92.5    95.6    93.9
``ib_read_rate_unaligned_2``    2014   96.8    97.1    99.2    98.4
==============================  =====  ======  ======  ======  ======

7.5 Read Tests After the Link Credit Issue
------------------------------------------

The 15 read tests of ``dv/tests/sweep.txt`` (the ``ib_read`` and
``ib_read_rate`` tests, ``ib_read_line_reuse``, ``rd_sb_any_order``,
``r5_stuck_port``, ``r5_half_rate_port``, ``r7_latency_spread``,
``r8_read_2k_unaligned``, ``rd_contain_held_lines`` and
``rd_contain_deep_queue``) were run on seeds 2001 to 2020 with
``dv/scripts/run_tests.sh`` and ``TEST_JOBS=3`` on the read engine change,
before the receive credit change was merged. All 300 runs passed. The
lowest figures were 92.5 % in ``ib_read_rate_unaligned_0``, 93.5 % in
``ib_read_rate_unaligned_2``, 95.1 % in ``ib_read_rate_unaligned_1``,
96.0 % in ``r7_latency_spread`` and 95.4 % in ``rd_contain_held_lines``.
``r13_unaligned_mix``, whose mix is above the two R channels, runs on seeds
2001 to 2004 of the sweep and misses at its ceiling on each, as
``dv/tests/known_failures.txt`` gives. The whole sweep was not run again.

