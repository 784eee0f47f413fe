==========================================
Torrevieja-RC Coverage
==========================================

1 Method
========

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

2 Results
=========

The figures of ``make coverage`` in a full ``.ci/run`` on a fresh clone are
given in the following table. The unit testbenches of ``make test`` are not
instrumented and add no data.

==================================  ========================  ======  ======
Figure                              Measured                  Target  Result
==================================  ========================  ======  ======
Line points of rtl/                 99.1 % (655 of 661)       90 %    pass
Branch points of rtl/               98.4 % (1535 of 1560)     90 %    pass
Line points, per instance           98.7 % (1085 of 1099)     none
Branch points, per instance         97.1 % (2168 of 2232)     none
Cover points not excluded           36 of 36 hit              all     pass
Runs of the test list with data     87 of 94                  all     pass
==================================  ========================  ======  ======

The seven runs without data are those of the known failures
(``r5_stuck_after_fast``, ``r6_unaligned_mps512`` and five seeds of the
unaligned read rate tests), which stop before their data is written and are
named in the report as skipped. No line of ``rtl/`` is excluded. The 6 line
points and 25 branch points not reached
are marked in the annotated sources.

3 Cover points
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
``c_timeout_meets_completion``  A completion arrives or is released for a tag in the cycle
                                its timer expires
``c_commit_old_window``         A running port is committed while TLPs routed under the
                                old window wait in its transmit queues
``c_zero_length_flush``         A zero-length read is queued behind writes it must wait for
``c_poison_among_several``      A poisoned completion is released for a read that has
                                another completion before or after it
``c_epoch_ring_full``           The epoch ring of a port is full
``c_side_queue_full``           The read side queue of trv_obreq is full
``c_rob_both_banks``            Both banks of one master's reorder buffer pass a line to
                                the completion walkers in the same cycle
``c_share_above``               A port holds more than its share of one master
``c_share_slow_full``           A read of a port whose link is slow waits for the port's
                                share of the masters
``c_every_tag_outstanding``     All 32 tags of a port are open at once
==============================  ==========================================================

Every point not excluded was hit in the runs above. ``c_share_above`` and
``c_share_slow_full`` were added after those runs, and the run of
``dr08_slow_port_reads`` on seed 1 hits both. ``c_commit_old_window``
and ``c_timeout_meets_completion`` were hit once each, by
``commit_queued_old_window`` and ``cpl_timeout_race``.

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

4 Exclusions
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
``cg_trigger.cp_fatal.contained``      A CONTAINED port discards every received beat before decode
                                       (rx_discard), so no error message reaches the trigger.
``cg_trigger.cp_nonfatal.contained``   A CONTAINED port discards every received beat before decode
                                       (rx_discard), so no error message reaches the trigger.
``cg_trigger.cp_malformed.contained``  A CONTAINED port discards every received beat before decode
                                       (rx_discard), so no TLP is checked.
``cg_trigger.cp_timeout.contained``    The flush answers every tag before the port reaches CONTAINED,
                                       and requests to a port that is not running are answered
                                       without a tag, so no timer runs.
``cg_trigger.cp_timeout.containing``   The flush is high in every CONTAINING cycle and masks the
                                       completion timer.
``cg_trigger.cp_txstall.contained``    The transmit queues of a port that is not running drop every
                                       TLP at once, so no queue head waits for credits.
=====================================  ==============================================================
