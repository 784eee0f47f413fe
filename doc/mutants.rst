=====================
Torrevieja-RC Mutants
=====================

1 Design of the mutant runs
===========================

1.1 Drawing
-----------

A mutant is a one-line fault in the RTL. It is applied to a copy of
``rtl/`` and never to the product, and the test named beside it must fail on
that copy. ``dv/mutants/draw.py`` lists every candidate line of the eight
units, leaving out comments, directives, declarations and generate loops,
and gives each line the first operator of a fixed list that applies to it.
The candidates are shuffled with ``shuf`` from a fixed seed, and the first
15 control lines and the first 15 data lines are taken. A line is a control
line when it holds a condition or names a valid, ready, state, grant,
pending, stall, flush, enable, full or empty signal.

The operators are tried in the order of the following table.

==============  ==========================================
Operator        Change
==============  ==========================================
``eq-ne``       ``==`` becomes ``!=``
``ne-eq``       ``!=`` becomes ``==``
``and-or``      ``&&`` becomes ``||``
``or-and``      ``||`` becomes ``&&``
``lt-le``       ``<`` becomes ``<=``
``ge-gt``       ``>=`` becomes ``>``
``plus-minus``  ``+ 1'b1`` becomes ``- 1'b1``
``one-zero``    ``1'b1`` becomes ``1'b0``
``zero-one``    ``1'b0`` becomes ``1'b1``
``drop-not``    the first ``!`` is removed
``band-bor``    ``&`` becomes ``|``
==============  ==========================================

The table ``dv/mutants/mutants.tsv`` holds each mutant's unit, file, line,
class, operator, old text, new text and killing test. It is committed before
any run. A row leaves it only when it does not build or its line is gone,
and a later draw only adds rows, of the class of the row that left.

1.2 Application and run
-----------------------

``dv/mutants/apply.py`` finds the old text in the copied file at the line
nearest the recorded one, since lines move as the RTL changes, and replaces
that line with the new text at the same indent. It fails when the old text
is gone. ``dv/mutants/run.sh`` first builds an unmutated copy, which fills
the compiler cache, and runs every named test on it. A test that fails there
fails the run, because its kills would mean nothing. Each mutant is then
built and run in its own copy, two compile jobs to a copy.

Each mutant ends with one of the results in the following table. Only
KILLED and WAIVED count as caught.

============  ================================================================
Result        Meaning
============  ================================================================
KILLED        The testbench reported a failure, its cycle watchdog included.
WAIVED        The test passed and ``dv/mutants/waived.txt`` lists the mutant.
SURVIVED      The test passed and the mutant is not waived.
TIMEOUT       The run passed 600 s of wall-clock time.
NOBUILD       The mutated copy did not build.
GONE          The old text was not found.
NORESULT      The run ended with neither a pass nor a reported failure.
============  ================================================================

2 The table
===========

The 30 rows of the table are spread over the units as given in the
following table. M05 (data) and M20 (control) left with their lines, and
M23 (data) because it did not build. M31 and M32 were drawn in the data
class and M33 in the control class.

=============  =======  ====  =====
Unit           Control  Data  Total
=============  =======  ====  =====
trv_tlrx       1        1     2
trv_ord        6        6     12
trv_dmaw       0        1     1
trv_dmar       1        1     2
trv_obreq      3        2     5
trv_fc         1        2     3
trv_ctn        1        1     2
trv_regs       2        1     3
All            15       15    30
=============  =======  ====  =====

The results of ``make mutants-ci`` in the ``.ci/run`` of main commit
1d6f47c are given in the following table. The run had ``MUTANT_JOBS=2`` on
8 cores shared with synthesis and two layout runs. The build time is that
of the mutated copy, and the test time that of its run against the named
test. The file is in ``rtl/``.

======  =========  ======================  =======  ============  =======================  ======  =========  ========
Mutant  Unit       File                    Class    Operator      Test                     Result  Build (s)  Test (s)
======  =========  ======================  =======  ============  =======================  ======  =========  ========
M01     trv_obreq  ``trv_obreq_wemit.v``   control  ``one-zero``  ``unit:trv_obreq_tb:1``  KILLED  55         2
M02     trv_ord    ``trv_ord_epoch.v``     data     ``zero-one``  ``unit:trv_ord_tb:1``    KILLED  28         3
M03     trv_ord    ``trv_ord_epoch.v``     control  ``drop-not``  ``unit:trv_ord_tb:1``    KILLED  32         4
M04     trv_tlrx   ``trv_tlrx.v``          data     ``or-and``    ``dr01_dest_flag:1``     KILLED  40         3
M06     trv_ord    ``trv_ord_epoch.v``     control  ``and-or``    ``unit:trv_ord_tb:1``    KILLED  25         3
M07     trv_regs   ``trv_regs.v``          control  ``and-or``    ``bringup:1``            KILLED  45         0
M08     trv_dmaw   ``trv_dmaw_master.v``   data     ``eq-ne``     ``ib_write:1``           KILLED  36         31
M09     trv_ord    ``trv_ord_peer.v``      data     ``ge-gt``     ``unit:trv_ord_tb:1``    KILLED  27         2
M10     trv_ord    ``trv_ord_tx_queue.v``  data     ``drop-not``  ``unit:trv_ord_tb:1``    KILLED  52         4
M11     trv_obreq  ``trv_obreq_tags.v``    control  ``eq-ne``     ``unit:trv_obreq_tb:1``  KILLED  60         1
M12     trv_ord    ``trv_ord_epoch.v``     control  ``or-and``    ``unit:trv_ord_tb:1``    KILLED  37         4
M13     trv_ctn    ``trv_ctn.v``           control  ``eq-ne``     ``ctn_contain_clear:1``  KILLED  40         0
M14     trv_regs   ``trv_regs.v``          control  ``zero-one``  ``bringup:1``            KILLED  40         0
M15     trv_ord    ``trv_ord_peer.v``      data     ``lt-le``     ``unit:trv_ord_tb:1``    WAIVED  9          3
M16     trv_fc     ``trv_fc.v``            data     ``zero-one``  ``bringup:1``            KILLED  41         1
M17     trv_dmar   ``trv_dmar_issue.v``    data     ``zero-one``  ``ib_read:1``            KILLED  42         4
M18     trv_ord    ``trv_ord_peer.v``      data     ``zero-one``  ``unit:trv_ord_tb:1``    KILLED  62         4
M19     trv_obreq  ``trv_obreq_rresp.v``   data     ``lt-le``     ``unit:trv_obreq_tb:1``  KILLED  91         0
M21     trv_ord    ``trv_ord_peer.v``      control  ``ne-eq``     ``unit:trv_ord_tb:1``    KILLED  65         2
M22     trv_regs   ``trv_regs_port.v``     data     ``zero-one``  ``bringup:1``            KILLED  40         0
M24     trv_ctn    ``trv_ctn.v``           data     ``zero-one``  ``bringup:1``            KILLED  40         0
M25     trv_tlrx   ``trv_tlrx.v``          control  ``and-or``    ``ob_read:1``            KILLED  40         19
M26     trv_fc     ``trv_fc.v``            data     ``zero-one``  ``main_mix:1``           KILLED  43         1
M27     trv_dmar   ``trv_dmar_issue.v``    control  ``and-or``    ``ib_read:1``            KILLED  37         0
M28     trv_obreq  ``trv_obreq_wr.v``      control  ``eq-ne``     ``unit:trv_obreq_tb:1``  KILLED  64         7
M29     trv_ord    ``trv_ord_rx.v``        control  ``and-or``    ``unit:trv_ord_tb:1``    KILLED  44         0
M30     trv_ord    ``trv_ord_peer.v``      control  ``and-or``    ``unit:trv_ord_tb:1``    KILLED  55         0
M31     trv_ord    ``trv_ord_rx.v``        data     ``and-or``    ``unit:trv_ord_tb:1``    KILLED  30         0
M32     trv_obreq  ``trv_obreq_wrpark.v``  data     ``zero-one``  ``main_mix:1``           WAIVED  38         8
M33     trv_fc     ``trv_fc.v``            control  ``zero-one``  ``bringup:1``            KILLED  43         0
======  =========  ======================  =======  ============  =======================  ======  =========  ========

All 30 mutants are caught, 28 killed and 2 waived, and none survived, timed
out or failed to build. The unmutated copy was built in 119 s, and the
whole run took 835 s of wall-clock time.

3 Waivers and their proofs
==========================

3.1 Method
----------

Each waiver is checked with eqy, the mutated copy (gate) against a clean
copy of the RTL (gold), at the module that holds the line or, where that
module's ports show the difference, at the lowest module whose ports hide
it. Both are read with ``read_slang`` from their own copy of ``rtl/``, so
the include files ``trv_defs.vh`` and ``trv_obreq_defs.vh`` come from that
copy. Parameters are those of the instance in the product. trv_top is built with
``NUM_PORTS = 4`` and passes it through trv_ord to ``u_peer`` and to
trv_obreq, which passes it through trv_obreq_wr to ``u_park``, so both
proofs use 4.

eqy matches the nets of the two copies by name and cuts the design at every
matched net, so each partition is proved with its matched inputs shared. A
register that differs only in its reset value must not be matched, or its
next-state logic would be compared and would differ during reset. It is left
inside the partitions instead, with the nets that read it, and those
partitions are proved sequentially, by SAT induction or by SymbiYosys. A gold
register without a reset starts unknown, and an unknown gold value is a
don't-care, while the gate starts from any value. Every port is compared.
A proof passes only when every partition passes. A failed, unknown or
timed-out partition fails it.

3.2 Results
-----------

The results from ``make mutants-eqy`` are given in the following table.
M15 was run on the RTL of main commit ed75ca2 with two partitions at a
time (``EQY_JOBS`` of 2), and M32 with the proof script of main commit
5121b74 on the same RTL with three, on a machine loaded by synthesis,
gate-level and layout runs. The run time is wall-clock
for the whole eqy run.

======  ================  ======================  ===========  ==========  ========  ======
Mutant  Module            Strategy and engine     Depth        Partitions  Run time  Result
======  ================  ======================  ===========  ==========  ========  ======
M15     trv_ord_peer      ``sat`` (Yosys SAT)     induction    2           175 s     pass
                                                  at step 1
M32     trv_obreq         ``sat``, then ``sby``   induction    3524        988 s     pass
                                                  to depth 4,
                          with abc pdr            then PDR
======  ================  ======================  ===========  ==========  ========  ======

3.3 M15 (trv_ord_peer)
----------------------

The loop of ``port_onehot`` runs once more and writes bit ``NUM_PORTS`` of a
``NUM_PORTS``-bit result, which Verilog drops. Every register is matched and
all matched nets are collected into one partition, which is therefore
combinational, so the SAT induction at step 1 is a complete proof. The
waiver stands, with the proof.

3.4 M02 (trv_ord_epoch), killed
-------------------------------

M02 resets the oldest-epoch pointer ``old`` to 255 instead of 0. ``old`` is
a port of trv_ord_epoch (``old_seq``), so the mutant differs at that module
in the first cycle after reset and cannot be equivalent there. No eqy proof
was made for it. The difference
reaches the ports of trv_ord. A barrier enqueued in the first cycle after
reset has its boundary at 0, and by the release condition of the Ordering
Specification, section 3.3, it waits for nothing. trv_ord_rx releases an
entry as it enters only when its boundary equals ``old``, so with 255 the
barrier is released one cycle later, after ``old`` has retired the empty
epoch.

The ordering bench therefore offers a read during reset, so that it is taken
in the first cycle after it, and then the same read with the unit idle. The
release condition reads only ``old``, ``cur`` and the counts, which hold the
same values in both cases, so the read must show on ``np_valid`` after the
same number of cycles. On the product both take 2 cycles. On M02 the first
takes 3, and the bench fails, so M02 is not waived.

3.5 M32 (trv_obreq_wrpark), proved at trv_obreq
-----------------------------------------------

M32 resets the park's pick register to 15 instead of 0. The claim does not
hold at the park's own ports. With the pick register, the turn flag, the
pick and the removal logic unmatched, and the valid outputs carrying their
logic into every partition that reads them (``amend``), eqy proves every
register of the park and every port other than the request fields equal.
The request-field ports (``cfg_kind``, ``cfg_resp``, ``cfg_id``,
``cfg_type1``, ``cfg_port``, ``cfg_reg``, ``cfg_data``, ``cfg_strb`` and
``b_id``) fail, 8 partitions of 178 in 301 s with the side queue of 4
entries. They follow the pick in every cycle, so in the first cycle after
reset they show the last entry instead of entry 0, while ``cfg_valid`` and
``b_valid`` are low.

In the RTL, trv_obreq_wr reads the ``cfg_`` fields only while the turn flag
is set, but it passes ``b_id`` on as its port ``run_b_id`` with
``run_b_valid``, so the difference also reaches the ports of trv_obreq_wr.
trv_obreq_bresp loads ``run_id`` only in a cycle in which its arbiter grants
the run source, which needs ``run_valid``.

The proof is therefore made at trv_obreq. trv_obreq_wr, its park with its
room counter, trv_obreq_bresp and its arbiter are flattened. The other
sub-modules are the same in both copies and are black boxes, whose outputs
are shared free inputs and whose inputs are compared. The pick, the turn
flag, the removal logic, the turn check of the picked entry, the pop of the
room counter with the mask popped and their registered copies, the
request-field nets and the arbiter's request and grant nets are left
unmatched. Every port of trv_obreq is compared. With the room counter that
frees an entry one cycle after it leaves, and the one-hot pick mask that
the entry compares read only under a removal also unmatched, all 3,524
partitions are proved, by SAT induction at a depth of at most 4 or, for
those that hold the pick and the turn flag, by PDR, which needs no depth.
The proof passes in 988 s with three jobs, and the waiver stands with it.

4 Make targets
==============

The targets that run the mutants are given in the following table.

===============  ======  =======================================================
Target           In CI   Action
===============  ======  =======================================================
``mutants-ci``   yes     The mutants of the units in ``MUTANT_UNITS`` (all by
                         default) through ``run.sh``, results in
                         ``build/mutants/results.txt``.
``mutants``      no      The mutants of every unit through ``run.sh``.
``mutants-eqy``  no      The eqy proof of each mutant in ``MUTANT_PROOFS``
                         (M15 and M32) against a clean copy, logs in
                         ``build/mutants/eqy``. ``EQY_JOBS`` partitions run at a
                         time, within ``EQY_TIMEOUT`` seconds each.
===============  ======  =======================================================
